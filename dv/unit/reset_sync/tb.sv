// Reset synchronizer test with random assertion and release times.
module tb;
  parameter PULSES = 2000;

  localparam HALF_PERIOD = 50;
  localparam WATCHDOG = PULSES * 16 + 100;

  reg  clk = 1'b0;
  reg  rst_n = 1'bx;
  wire rst_sync_n;

  always #HALF_PERIOD clk = ~clk;

  lk_reset_sync dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // MODEL
  // The output must rise exactly at the second rising clock edge after rst_n rises, and fall
  // with rst_n, without waiting for the clock.
  integer errors = 0;
  integer edges_since_release = 0;
  integer releases = 0;
  integer early_asserts = 0;
  time last_clock_edge = 0;

  always @(posedge clk) begin
    last_clock_edge = $time;
    if (rst_n === 1'b1) edges_since_release = edges_since_release + 1;
  end

  always @(rst_n) begin
    edges_since_release = 0;
    #1;
    if (rst_n === 1'b0 && rst_sync_n !== 1'b0) begin
      errors = errors + 1;
      $error("time %0t: output %b one step after reset asserted", $time, rst_sync_n);
    end
  end

  always @(rst_sync_n) begin
    if (rst_sync_n === 1'b1 && !(edges_since_release == 2 && $time == last_clock_edge)) begin
      errors = errors + 1;
      $error("time %0t: output released after %0d edges", $time, edges_since_release);
    end
    if (rst_sync_n !== 1'b1 && rst_sync_n !== 1'b0 && rst_n === 1'b0) begin
      errors = errors + 1;
      $error("time %0t: output unknown during reset", $time);
    end
  end

  always @(negedge clk) begin
    if (rst_n === 1'b0 && rst_sync_n !== 1'b0) begin
      errors = errors + 1;
      $error("time %0t: output %b while rst_n is low", $time, rst_sync_n);
    end
    if (rst_n === 1'b1 && edges_since_release >= 2 && rst_sync_n !== 1'b1) begin
      errors = errors + 1;
      $error("time %0t: output %b after %0d edges", $time, rst_sync_n, edges_since_release);
    end
    if (rst_n === 1'b1 && edges_since_release < 2 && rst_sync_n !== 1'b0) begin
      errors = errors + 1;
      $error("time %0t: output %b after only %0d edges", $time, rst_sync_n, edges_since_release);
    end
  end

  // STIMULUS
  // Changes of rst_n keep away from both clock edges, so neither the release nor the checks at the
  // falling edge race with them in simulation.
  task automatic wait_offset;
    input integer edges;
    integer phase;
    integer target;
    begin
      repeat (edges) @(posedge clk);
      phase  = ($time - HALF_PERIOD) % (2 * HALF_PERIOD);
      target = 10 + $urandom % (2 * HALF_PERIOD - 20);
      if (target > HALF_PERIOD - 5 && target < HALF_PERIOD + 5) target = target + 10;
      if (target > phase + 2) #(target - phase);
      else #(target + 2 * HALF_PERIOD - phase);
    end
  endtask

  integer n;
  integer high_edges;

  initial begin
    #3 rst_n = 1'b0;
    wait_offset(2);
    for (n = 0; n < PULSES; n = n + 1) begin
      rst_n = 1'b1;
      releases = releases + 1;

      // Zero or one edge re-asserts reset before the release completes.
      high_edges = $urandom % 7;
      if (high_edges < 2) early_asserts = early_asserts + 1;
      wait_offset(high_edges);
      rst_n = 1'b0;

      // A short low pulse may fall between two edges.
      wait_offset($urandom % 4);
    end
    rst_n = 1'b1;
    wait_offset(4);

    if (early_asserts < PULSES / 10) begin
      errors = errors + 1;
      $error("only %0d reset pulses ended before the release", early_asserts);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

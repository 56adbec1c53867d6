// Register block test against a model of the documented register map.
module tb;
  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter CYCLES = 40000;

  `include "lk_defs.vh"
  `include "lk_regmap.vh"

  localparam COUNTERS = LK_THREADS * LK_CNT_COUNT;
  localparam EVENT_W = COUNTERS * LK_CNT_INC_W;
  localparam RESETS = 4;
  localparam WATCHDOG = CYCLES + RESETS * 20 + 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg reg_valid = 1'b0;
  reg reg_write = 1'b0;
  reg [LK_REG_ADDR_W-1:0] reg_addr = {LK_REG_ADDR_W{1'b0}};
  reg [LK_REG_DATA_W-1:0] reg_wdata = {LK_REG_DATA_W{1'b0}};
  wire [LK_REG_DATA_W-1:0] reg_rdata;
  reg [EVENT_W-1:0] reg_event_inc = {EVENT_W{1'b0}};
  wire reg_mdp_enable;
  wire [LK_THREADS-1:0] reg_full_search;
  wire [LK_CTRL_SSIT_CLEAR_W-1:0] reg_ssit_clear_log2;
  reg [LK_THREADS-1:0] dis_flt_mode = {LK_THREADS{1'b0}};

  always #5 clk = ~clk;

  lk_regs #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_valid(reg_valid),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_rdata(reg_rdata),
      .reg_event_inc(reg_event_inc),
      .reg_mdp_enable(reg_mdp_enable),
      .reg_full_search(reg_full_search),
      .reg_ssit_clear_log2(reg_ssit_clear_log2),
      .dis_flt_mode(dis_flt_mode)
  );

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // MODEL STATE
  reg [LK_CNT_W-1:0] model_count[0:COUNTERS-1];
  reg [LK_CNT_INC_W-1:0] model_pending[0:COUNTERS-1];  // events seen last cycle, added this cycle
  reg model_mdp_enable;
  reg [LK_THREADS-1:0] model_full_search;
  reg [4:0] model_ssit_clear_log2;
  reg [LK_REG_DATA_W-1:0] model_rdata;
  reg [LK_REG_DATA_W-1:0] config_expected;

  // COVERAGE COUNTS
  integer errors = 0;
  integer reads = 0;
  integer writes = 0;
  integer unmapped_reads = 0;
  integer ignored_writes = 0;
  integer write_with_event = 0;
  integer wraps = 0;
  integer first_cycle_accesses = 0;
  integer status_reads[0:(1<<LK_THREADS)-1];  // per value of the mode inputs
  integer increments[0:COUNTERS*4-1];  // per counter and increment value

  task automatic model_reset;
    integer k;
    begin
      for (k = 0; k < COUNTERS; k = k + 1) begin
        model_count[k]   = {LK_CNT_W{1'b0}};
        model_pending[k] = {LK_CNT_INC_W{1'b0}};
      end
      model_mdp_enable = 1'b1;
      model_full_search = {LK_THREADS{1'b0}};
      model_ssit_clear_log2 = 5'd20;
      model_rdata = {LK_REG_DATA_W{1'b0}};
    end
  endtask

  // Address decode of the documented map: word-aligned only, counters contiguous from 0x100.
  function integer counter_of;
    input [LK_REG_ADDR_W-1:0] addr;
    begin
      counter_of = -1;
      if (addr >= 12'h100 && addr < 12'h100 + 4 * COUNTERS && addr[1:0] == 2'b00)
        counter_of = (addr - 12'h100) / 4;
    end
  endfunction

  function [LK_REG_DATA_W-1:0] model_read;
    input [LK_REG_ADDR_W-1:0] addr;
    integer k;
    begin
      k = counter_of(addr);
      model_read = 32'h0;
      if (addr == 12'h000) model_read = config_expected;
      else if (addr == 12'h004) begin
        model_read[0] = model_mdp_enable;
        model_read[8+:LK_THREADS] = model_full_search;
        model_read[20:16] = model_ssit_clear_log2;
      end else if (addr == 12'h008) begin
        model_read[0+:LK_THREADS] = dis_flt_mode;
      end else if (k >= 0) model_read = model_count[k];
    end
  endfunction

  // One clock of the model, for the access and events driven in this cycle.
  task automatic model_clock;
    integer k;
    reg [LK_CNT_W:0] sum;
    begin
      if (reg_valid && !reg_write) begin
        model_rdata = model_read(reg_addr);
        reads = reads + 1;
        if (reg_addr != 12'h000 && reg_addr != 12'h004 && reg_addr != 12'h008 &&
            counter_of(reg_addr) < 0)
          unmapped_reads = unmapped_reads + 1;
        if (reg_addr == 12'h008) status_reads[dis_flt_mode] = status_reads[dis_flt_mode] + 1;
      end
      if (reg_valid && reg_write) begin
        writes = writes + 1;
        if (reg_addr == 12'h004) begin
          model_mdp_enable = reg_wdata[0];
          model_full_search = reg_wdata[8+:LK_THREADS];
          model_ssit_clear_log2 = reg_wdata[20:16];
        end else if (counter_of(reg_addr) < 0) begin
          ignored_writes = ignored_writes + 1;
        end
      end
      for (k = 0; k < COUNTERS; k = k + 1) begin
        if (reg_valid && reg_write && counter_of(reg_addr) == k) begin
          sum = reg_wdata + model_pending[k];
          if (model_pending[k] != 0) write_with_event = write_with_event + 1;
        end else begin
          sum = model_count[k] + model_pending[k];
        end
        if (sum[LK_CNT_W]) wraps = wraps + 1;
        model_count[k] = sum[LK_CNT_W-1:0];
        model_pending[k] = reg_event_inc[k*LK_CNT_INC_W+:LK_CNT_INC_W];
        increments[k*4+model_pending[k]] = increments[k*4+model_pending[k]] + 1;
      end
    end
  endtask

  // CHECKS
  // reg_rdata must show the last read one cycle later and hold it until the next read.
  task automatic check_outputs;
    begin
      if (reg_rdata !== model_rdata) begin
        errors = errors + 1;
        $error("cycle %0d: reg_rdata %h, expected %h", cycle, reg_rdata, model_rdata);
      end
      if (reg_mdp_enable !== model_mdp_enable || reg_full_search !== model_full_search ||
          reg_ssit_clear_log2 !== model_ssit_clear_log2) begin
        errors = errors + 1;
        $error("cycle %0d: control outputs %b %b %0d, expected %b %b %0d", cycle, reg_mdp_enable,
               reg_full_search, reg_ssit_clear_log2, model_mdp_enable, model_full_search,
               model_ssit_clear_log2);
      end
    end
  endtask

  // STIMULUS
  function [LK_REG_ADDR_W-1:0] random_addr;
    input integer dummy;
    integer choice;
    begin
      choice = $urandom % 100;
      if (choice < 60) random_addr = 12'h100 + 4 * ($urandom % COUNTERS);
      else if (choice < 70) random_addr = 12'h004;
      else if (choice < 75) random_addr = 12'h000;
      else if (choice < 80) random_addr = 12'h008;
      else if (choice < 87) random_addr = 12'h100 + 4 * COUNTERS + 4 * ($urandom % 8);
      else if (choice < 90) random_addr = 12'h100 + 4 * ($urandom % COUNTERS) + 1 + $urandom % 3;
      else random_addr = $urandom;
    end
  endfunction

  function [LK_REG_DATA_W-1:0] random_data;
    input integer dummy;
    begin
      case ($urandom % 4)
        0: random_data = 32'hffff_fff8 + $urandom % 8;
        1: random_data = 32'h0;
        default: random_data = $urandom;
      endcase
    end
  endfunction

  task automatic drive_random;
    input integer access_percent;
    integer k;
    integer choice;
    begin
      choice = $urandom % 100;
      reg_valid = choice < access_percent;
      reg_write = $urandom % 2;
      reg_addr = random_addr(0);
      reg_wdata = random_data(0);
      dis_flt_mode = $urandom;
      for (k = 0; k < COUNTERS; k = k + 1) begin
        choice = $urandom % 8;
        reg_event_inc[k*LK_CNT_INC_W+:LK_CNT_INC_W] = (choice < 4) ? 2'd0 : choice - 4;
      end
      // Bursts of all-3 increments make wraps reachable after near-wrap writes.
      if ($urandom % 50 == 0) reg_event_inc = {EVENT_W{1'b1}};
    end
  endtask

  // Drive at the falling edge, step the model at the rising edge, check at the next falling edge.
  task automatic run_cycle;
    input integer access_percent;
    begin
      drive_random(access_percent);
      @(posedge clk);
      if (rst_n) model_clock;
      @(negedge clk);
      check_outputs;
    end
  endtask

  // An asynchronous reset lands between edges in mid-traffic, holds with traffic on the port, and
  // is released at a falling edge with an access already on the port for the first cycle.
  task automatic reset_pulse;
    input integer low_cycles;
    integer n;
    begin
      #($urandom % 4 + 1);
      rst_n = 1'b0;
      model_reset;
      #1;
      check_outputs;
      @(negedge clk);
      for (n = 0; n < low_cycles; n = n + 1) run_cycle(80);
      rst_n = 1'b1;
      drive_random(0);
      reg_valid = 1'b1;
      reg_write = $urandom % 2;
      first_cycle_accesses = first_cycle_accesses + 1;
      @(posedge clk);
      model_clock;
      @(negedge clk);
      check_outputs;
    end
  endtask

  integer n;
  integer k;
  integer missing;

  initial begin
    config_expected = 32'h0;
    config_expected[7:0] = LQ_ENTRIES;
    config_expected[15:8] = SQ_ENTRIES;
    config_expected[19:16] = $clog2(FLT_COUNTERS);
    config_expected[23:20] = LK_THREADS;
    for (k = 0; k < COUNTERS * 4; k = k + 1) increments[k] = 0;
    for (k = 0; k < (1 << LK_THREADS); k = k + 1) status_reads[k] = 0;
    model_reset;

    // RESET VALUES
    // The first access reads the control register in the first cycle after reset.
    @(negedge clk);
    run_cycle(80);
    rst_n = 1'b1;
    reg_valid = 1'b1;
    reg_write = 1'b0;
    reg_addr = 12'h004;
    reg_event_inc = {EVENT_W{1'b0}};
    first_cycle_accesses = first_cycle_accesses + 1;
    @(posedge clk);
    model_clock;
    @(negedge clk);
    check_outputs;
    if (reg_rdata !== 32'h0014_0001) begin
      errors = errors + 1;
      $error("control reads %h after reset", reg_rdata);
    end
    reg_valid = 1'b0;
    for (k = 0; k < COUNTERS + 3; k = k + 1) begin
      reg_valid = 1'b1;
      reg_write = 1'b0;
      reg_addr = (k == 0) ? 12'h000 : (k == 1) ? 12'h004 : (k == 2) ? 12'h008 :
          12'h100 + 4 * (k - 3);
      dis_flt_mode = k[LK_THREADS-1:0];
      @(posedge clk);
      model_clock;
      @(negedge clk);
      check_outputs;
    end

    // RANDOM TRAFFIC WITH RESETS
    for (n = 0; n < CYCLES; n = n + 1) begin
      if (n % (CYCLES / RESETS) == CYCLES / RESETS / 2) reset_pulse(1 + $urandom % 6);
      else run_cycle(60);
    end
    reg_valid = 1'b0;
    reg_event_inc = {EVENT_W{1'b0}};
    run_cycle(0);

    // COVERAGE
    missing = 0;
    for (k = 0; k < COUNTERS * 4; k = k + 1) if (increments[k] == 0) missing = missing + 1;
    for (k = 0; k < (1 << LK_THREADS); k = k + 1) if (status_reads[k] < 20) missing = missing + 1;
    if (missing != 0 || unmapped_reads < 100 || ignored_writes < 100 || write_with_event < 100 ||
        wraps < 10 || first_cycle_accesses != RESETS + 1) begin
      errors = errors + 1;
      $error("coverage: %0d increment or status values missing, %0d unmapped reads, %0d ignored writes",
             missing, unmapped_reads, ignored_writes);
      $error("coverage: %0d writes with events, %0d wraps, %0d first-cycle accesses",
             write_with_event, wraps, first_cycle_accesses);
    end
    if (errors != 0) $fatal(1, "%0d errors after %0d reads and %0d writes", errors, reads, writes);
    $display("TEST PASSED");
    $finish;
  end

endmodule

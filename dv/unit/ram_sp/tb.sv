// Random traffic test of the single-port RAM wrapper against an array model.
module tb;
  parameter WIDTH = 64;
  parameter DEPTH = 64;
  parameter CYCLES = 20000;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam WATCHDOG = DEPTH + CYCLES + 100;

  // Mapping rule of the wrapper: flops up to 4,096 bits, else 256 x 64 tiles
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
  localparam ROWS = DEPTH / 256;
  localparam COLUMNS = WIDTH / 64;

  reg clk = 1'b0;
  reg en = 1'b0;
  reg write = 1'b0;
  reg [ADDR_W-1:0] addr = {ADDR_W{1'b0}};
  reg [WIDTH-1:0] wdata = {WIDTH{1'b0}};
  wire [WIDTH-1:0] rdata;

  always #5 clk = ~clk;

  lk_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .en(en),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // STRUCTURE
  // A reference into the expected implementation fails elaboration if the wrapper took the other path.
  generate
    if (USE_MACRO) begin : g_expect_macro
      wire [63:0] last_tile = dut.g_macro.g_row[ROWS-1].g_column[COLUMNS-1].u_macro.rd_out;
    end else begin : g_expect_flops
      wire [WIDTH-1:0] first_word = dut.g_flops.mem[0];
    end
  endgenerate

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // MODEL
  reg [WIDTH-1:0] model[0:DEPTH-1];
  reg [WIDTH-1:0] expected;
  reg expected_valid = 1'b0;
  integer errors = 0;
  integer reads = 0;
  integer writes = 0;
  integer read_after_write = 0;
  reg [ADDR_W-1:0] last_write_addr = {ADDR_W{1'b0}};

  function [WIDTH-1:0] random_word;
    input integer dummy;
    integer k;
    begin
      for (k = 0; k < WIDTH; k = k + 1) random_word[k] = $urandom % 2;
    end
  endfunction

  function [ADDR_W-1:0] random_addr;
    input integer dummy;
    begin
      random_addr = $urandom % DEPTH;
    end
  endfunction

  // Inputs change at the falling edge. The model takes the access as the wrapper will at the next
  // rising edge, and the output is compared at every falling edge once a read has happened.
  task automatic access;
    input do_en;
    input do_write;
    input [ADDR_W-1:0] a;
    input [WIDTH-1:0] d;
    begin
      en = do_en;
      write = do_write;
      addr = a;
      wdata = d;
      if (do_en && do_write) begin
        model[a] = d;
        writes = writes + 1;
        last_write_addr = a;
      end else if (do_en) begin
        expected = model[a];
        expected_valid = 1'b1;
        reads = reads + 1;
      end
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        errors = errors + 1;
        $error("cycle %0d: rdata %h, expected %h", cycle, rdata, expected);
      end
    end
  endtask

  integer n;
  integer choice;
  reg was_write;

  initial begin
    @(negedge clk);

    // FILL
    for (n = 0; n < DEPTH; n = n + 1) access (1'b1, 1'b1, n, random_word(0));

    // RANDOM TRAFFIC
    was_write = 1'b0;
    for (n = 0; n < CYCLES; n = n + 1) begin
      choice = $urandom % 100;
      if (choice < 10) begin
        access (1'b0, $urandom % 2, random_addr(0), random_word(0));
        was_write = 1'b0;
      end else if (choice < 50) begin
        access (1'b1, 1'b1, random_addr(0), random_word(0));
        was_write = 1'b1;
      end else if (choice < 70 && was_write) begin
        access (1'b1, 1'b0, last_write_addr, random_word(0));
        read_after_write = read_after_write + 1;
        was_write = 1'b0;
      end else begin
        access (1'b1, 1'b0, random_addr(0), random_word(0));
        was_write = 1'b0;
      end
    end
    access (1'b0, 1'b0, {ADDR_W{1'b0}}, {WIDTH{1'b0}});

    if (reads < CYCLES / 4 || writes < CYCLES / 4 || read_after_write < CYCLES / 20) begin
      errors = errors + 1;
      $error("too little traffic: %0d reads, %0d writes, %0d reads after a write", reads, writes,
             read_after_write);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

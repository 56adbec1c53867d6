// Random traffic test of the one-read one-write RAM wrapper against an array model.
module tb;
  parameter WIDTH = 64;
  parameter DEPTH = 64;
  parameter CYCLES = 20000;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam WATCHDOG = DEPTH + CYCLES + 100;

  // Mapping rule of the wrapper: flops up to 4,096 bits, else 128 x 64 tiles where the depth
  // allows and 64 x 64 tiles otherwise
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
  localparam MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : 64;
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLUMNS = WIDTH / 64;

  reg clk = 1'b0;
  reg rd_en = 1'b0;
  reg [ADDR_W-1:0] rd_addr = {ADDR_W{1'b0}};
  wire [WIDTH-1:0] rd_data;
  reg wr_en = 1'b0;
  reg [ADDR_W-1:0] wr_addr = {ADDR_W{1'b0}};
  reg [WIDTH-1:0] wr_data = {WIDTH{1'b0}};

  always #5 clk = ~clk;

  lk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // STRUCTURE
  // A reference into the expected implementation fails elaboration if the wrapper took another path.
  generate
    if (USE_MACRO && MACRO_DEPTH == 128) begin : g_expect_128
      wire [63:0] last_tile = dut.g_macro.g_row[ROWS-1].g_column[COLUMNS-1].g_128.u_macro.rdata_out;
    end else if (USE_MACRO) begin : g_expect_64
      wire [63:0] last_tile = dut.g_macro.g_row[ROWS-1].g_column[COLUMNS-1].g_64.u_macro.rdata_out;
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
  integer collisions = 0;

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

  // Inputs change at the falling edge and the output is compared at every falling edge once a read
  // has happened. A read of the address written in the same cycle expects the old word.
  task automatic access;
    input do_read;
    input [ADDR_W-1:0] ra;
    input do_write;
    input [ADDR_W-1:0] wa;
    input [WIDTH-1:0] d;
    begin
      rd_en   = do_read;
      rd_addr = ra;
      wr_en   = do_write;
      wr_addr = wa;
      wr_data = d;
      if (do_read) begin
        expected = model[ra];
        expected_valid = 1'b1;
        reads = reads + 1;
      end
      if (do_write) begin
        model[wa] = d;
        writes = writes + 1;
      end
      if (do_read && do_write && ra == wa) collisions = collisions + 1;
      @(negedge clk);
      if (expected_valid && rd_data !== expected) begin
        errors = errors + 1;
        $error("cycle %0d: rd_data %h, expected %h", cycle, rd_data, expected);
      end
    end
  endtask

  integer n;
  reg do_read;
  reg do_write;
  reg [ADDR_W-1:0] ra;
  reg [ADDR_W-1:0] wa;

  initial begin
    @(negedge clk);

    // FILL
    for (n = 0; n < DEPTH; n = n + 1) access (1'b0, {ADDR_W{1'b0}}, 1'b1, n, random_word(0));

    // RANDOM TRAFFIC
    for (n = 0; n < CYCLES; n = n + 1) begin
      do_read = ($urandom % 100) < 70;
      do_write = ($urandom % 100) < 60;
      wa = random_addr(0);
      ra = (($urandom % 100) < 25) ? wa : random_addr(0);
      access (do_read, ra, do_write, wa, random_word(0));
    end
    access (1'b0, {ADDR_W{1'b0}}, 1'b0, {ADDR_W{1'b0}}, {WIDTH{1'b0}});

    if (reads < CYCLES / 2 || writes < CYCLES / 2 || collisions < CYCLES / 20) begin
      errors = errors + 1;
      $error("too little traffic: %0d reads, %0d writes, %0d same-address collisions", reads,
             writes, collisions);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Filter hash test against a column-wise H3 computation from the same matrices.
module tb;
  parameter FLT_COUNTERS = 512;
  parameter CYCLES = 50000;

  `include "lk_h3_table.vh"

  localparam INDEX_W = $clog2(FLT_COUNTERS);
  localparam WATCHDOG = CYCLES + 200;

  reg clk = 1'b0;
  reg [LK_H3_IN_W-1:0] line_addr = {LK_H3_IN_W{1'b0}};
  wire [INDEX_W-1:0] index_a;
  wire [INDEX_W-1:0] index_b;

  always #5 clk = ~clk;

  lk_h3_hash #(
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .line_addr(line_addr),
      .index_a  (index_a),
      .index_b  (index_b)
  );

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // REFERENCE
  // H3 as usually stated: the hash is the XOR of one column per set address bit, column i holding
  // bit i of each row.
  function [INDEX_W-1:0] h3;
    input [LK_H3_ROWS*LK_H3_IN_W-1:0] matrix;
    input [LK_H3_IN_W-1:0] addr;
    integer i;
    integer j;
    reg [INDEX_W-1:0] column;
    begin
      h3 = {INDEX_W{1'b0}};
      for (i = 0; i < LK_H3_IN_W; i = i + 1) begin
        for (j = 0; j < INDEX_W; j = j + 1) column[j] = matrix[j*LK_H3_IN_W+i];
        if (addr[i]) h3 = h3 ^ column;
      end
    end
  endfunction

  integer errors = 0;
  integer differ = 0;
  integer checked = 0;
  integer hits_a[0:FLT_COUNTERS-1];
  integer hits_b[0:FLT_COUNTERS-1];

  task automatic check;
    input [LK_H3_IN_W-1:0] addr;
    reg [INDEX_W-1:0] expected_a;
    reg [INDEX_W-1:0] expected_b;
    begin
      line_addr = addr;
      @(negedge clk);
      expected_a = h3(LK_H3_MATRIX_A, addr);
      expected_b = h3(LK_H3_MATRIX_B, addr);
      if (index_a !== expected_a || index_b !== expected_b) begin
        errors = errors + 1;
        $error("line %h: indices %h %h, expected %h %h", addr, index_a, index_b, expected_a,
               expected_b);
      end
      if (expected_a != expected_b) differ = differ + 1;
      hits_a[expected_a] = hits_a[expected_a] + 1;
      hits_b[expected_b] = hits_b[expected_b] + 1;
      checked = checked + 1;
    end
  endtask

  function [LK_H3_IN_W-1:0] random_line;
    input integer dummy;
    begin
      random_line = {$urandom, $urandom};
    end
  endfunction

  integer n;
  integer empty_a;
  integer empty_b;
  integer differ_random;

  initial begin
    for (n = 0; n < FLT_COUNTERS; n = n + 1) begin
      hits_a[n] = 0;
      hits_b[n] = 0;
    end
    @(negedge clk);

    // DIRECTED
    check({LK_H3_IN_W{1'b0}});
    check({LK_H3_IN_W{1'b1}});
    for (n = 0; n < LK_H3_IN_W; n = n + 1) check({{LK_H3_IN_W - 1{1'b0}}, 1'b1} << n);

    // RANDOM LINES
    differ = 0;
    for (n = 0; n < CYCLES; n = n + 1) check(random_line(0));
    differ_random = differ;

    // SPREAD
    empty_a = 0;
    empty_b = 0;
    for (n = 0; n < FLT_COUNTERS; n = n + 1) begin
      if (hits_a[n] == 0) empty_a = empty_a + 1;
      if (hits_b[n] == 0) empty_b = empty_b + 1;
    end

    // Two independent hashes agree on about one address in FLT_COUNTERS.
    if (differ_random < CYCLES - CYCLES / 50) begin
      errors = errors + 1;
      $error("hashes differ for only %0d of %0d addresses", differ_random, CYCLES);
    end
    if (empty_a != 0 || empty_b != 0) begin
      errors = errors + 1;
      $error("%0d and %0d counters never indexed", empty_a, empty_b);
    end
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule

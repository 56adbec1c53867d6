// Two H3 hashes of a line address into filter counter indices.
module lk_h3_hash #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    line_addr,
    index_a,
    index_b
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_h3_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [LK_LINE_W-1:0] line_addr;
  output wire [LK_FLT_IDX_W-1:0] index_a;
  output wire [LK_FLT_IDX_W-1:0] index_b;

  genvar bit_index;

  generate
    if (FLT_COUNTERS != (1 << LK_FLT_IDX_W) || LK_FLT_IDX_W > LK_H3_ROWS
        || LK_H3_IN_W != LK_LINE_W) begin : g_unsupported
      // filter or line size outside the table stops elaboration
      lk_h3_hash_unsupported_filter_size u_unsupported ();
    end

    // PARITY TREES
    for (bit_index = 0; bit_index < LK_FLT_IDX_W; bit_index = bit_index + 1) begin : g_bit
      assign index_a[bit_index] = ^(line_addr & LK_H3_MATRIX_A[bit_index*LK_H3_IN_W+:LK_H3_IN_W]);
      assign index_b[bit_index] = ^(line_addr & LK_H3_MATRIX_B[bit_index*LK_H3_IN_W+:LK_H3_IN_W]);
    end
  endgenerate

endmodule

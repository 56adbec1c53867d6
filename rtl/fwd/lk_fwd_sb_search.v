// Store buffer search of one load pipe.
module lk_fwd_sb_search (
    clk,
    rst_n,

    ld_valid_s2,
    ld_thread_s2,
    ld_word_s2,
    ld_mask_s2,
    ld_thread_s3,
    ld_word_s3,
    ld_mask_s3,
    ld_frame_s3,

    sb_fwd_valid,
    sb_fwd_thread,
    sb_fwd_line,
    sb_fwd_mask,
    sb_fwd_data,
    sb_fwd_atomic,
    sb_fwd_rob,
    sb_fwd_younger,

    hit_s3,
    rob_s3,
    atomic_s3,
    cover_s3,
    data_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam B = LK_SB_ENTRIES;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam LINE_IN_PAGE_W = LK_PAGE_OFF_W - LK_LINE_OFF_W;
  localparam LINE_BITS = 8 * LK_LINE_BYTES;

  input wire clk;
  input wire rst_n;

  input wire ld_valid_s2;
  input wire [LK_TID_W-1:0] ld_thread_s2;
  input wire [WORD_IDX_W-1:0] ld_word_s2;
  input wire [LK_WORD_BYTES-1:0] ld_mask_s2;
  input wire [LK_TID_W-1:0] ld_thread_s3;
  input wire [WORD_IDX_W-1:0] ld_word_s3;
  input wire [LK_WORD_BYTES-1:0] ld_mask_s3;
  input wire [LK_PPN_W-1:0] ld_frame_s3;

  input wire [B-1:0] sb_fwd_valid;
  input wire [B*LK_TID_W-1:0] sb_fwd_thread;
  input wire [B*LK_LINE_W-1:0] sb_fwd_line;
  input wire [B*LK_LINE_BYTES-1:0] sb_fwd_mask;
  input wire [B*LINE_BITS-1:0] sb_fwd_data;
  input wire [B-1:0] sb_fwd_atomic;
  input wire [B*LK_ROB_W-1:0] sb_fwd_rob;
  input wire [B*B-1:0] sb_fwd_younger;

  output wire hit_s3;
  output reg [LK_ROB_W-1:0] rob_s3;
  output reg atomic_s3;
  output reg cover_s3;
  output reg [LK_XLEN-1:0] data_s3;

  genvar entry;
  integer bit_index;

  // STAGE 2 CANDIDATES
  wire [B-1:0] candidate;
  reg [B-1:0] candidate_q;

  generate
    for (entry = 0; entry < B; entry = entry + 1) begin : g_stage2
      wire [LK_LINE_BYTES-1:0] line_mask;
      wire [LK_WORD_BYTES-1:0] slice;

      assign line_mask = sb_fwd_mask[entry*LK_LINE_BYTES+:LK_LINE_BYTES];
      assign slice = line_mask[8*ld_word_s2[LK_WORD_OFF_W-1:0]+:8];
      assign candidate[entry] = ld_valid_s2 && sb_fwd_valid[entry] &&
          (sb_fwd_thread[entry*LK_TID_W+:LK_TID_W] == ld_thread_s2) &&
          (sb_fwd_line[entry*LK_LINE_W+:LINE_IN_PAGE_W] ==
           ld_word_s2[WORD_IDX_W-1:LK_WORD_OFF_W]) &&
          (|(slice & ld_mask_s2));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) candidate_q <= {B{1'b0}};
    else candidate_q <= candidate;
  end

  // STAGE 3 CONFIRM
  wire [LK_LINE_W-1:0] ld_line_s3;
  wire [B-1:0] confirmed;
  wire [B-1:0] youngest;
  wire [LK_WORD_BYTES-1:0] slice_s3[0:B-1];
  wire [LK_XLEN-1:0] word_s3[0:B-1];

  assign ld_line_s3 = {ld_frame_s3, ld_word_s3[WORD_IDX_W-1:LK_WORD_OFF_W]};

  generate
    for (entry = 0; entry < B; entry = entry + 1) begin : g_confirm
      wire [LK_LINE_BYTES-1:0] line_mask;
      wire [LINE_BITS-1:0] line_data;

      assign line_mask = sb_fwd_mask[entry*LK_LINE_BYTES+:LK_LINE_BYTES];
      assign line_data = sb_fwd_data[entry*LINE_BITS+:LINE_BITS];
      assign slice_s3[entry] = line_mask[8*ld_word_s3[LK_WORD_OFF_W-1:0]+:8];
      assign word_s3[entry] = line_data[64*ld_word_s3[LK_WORD_OFF_W-1:0]+:64];
      assign confirmed[entry] = candidate_q[entry] && sb_fwd_valid[entry] &&
          (sb_fwd_thread[entry*LK_TID_W+:LK_TID_W] == ld_thread_s3) &&
          (sb_fwd_line[entry*LK_LINE_W+:LK_LINE_W] == ld_line_s3) &&
          (|(slice_s3[entry] & ld_mask_s3));
    end
  endgenerate

  // YOUNGEST CONFIRMED
  generate
    for (entry = 0; entry < B; entry = entry + 1) begin : g_youngest
      wire [B-1:0] younger_than_entry;
      genvar other;
      for (other = 0; other < B; other = other + 1) begin : g_column
        assign younger_than_entry[other] = sb_fwd_younger[other*B+entry];
      end
      assign youngest[entry] = confirmed[entry] && !(|(confirmed & younger_than_entry));
    end
  endgenerate

  assign hit_s3 = |confirmed;

  // SELECTED ENTRY
  reg [LK_WORD_BYTES-1:0] slice_selected;

  always @(*) begin
    rob_s3 = {LK_ROB_W{1'b0}};
    atomic_s3 = 1'b0;
    slice_selected = {LK_WORD_BYTES{1'b0}};
    data_s3 = {LK_XLEN{1'b0}};
    for (bit_index = 0; bit_index < B; bit_index = bit_index + 1) begin
      if (youngest[bit_index]) begin
        rob_s3 = rob_s3 | sb_fwd_rob[bit_index*LK_ROB_W+:LK_ROB_W];
        atomic_s3 = atomic_s3 | sb_fwd_atomic[bit_index];
        slice_selected = slice_selected | slice_s3[bit_index];
        data_s3 = data_s3 | word_s3[bit_index];
      end
    end
    cover_s3 = ((slice_selected & ld_mask_s3) == ld_mask_s3);
  end

endmodule

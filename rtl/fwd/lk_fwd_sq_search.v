// Store queue search of one load pipe.
module lk_fwd_sq_search #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    ld_valid_s2,
    ld_thread_s2,
    ld_rob_s2,
    ld_word_s2,
    ld_mask_s2,
    ld_frame_s3,

    sq_fwd_valid,
    sq_fwd_thread,
    sq_fwd_kind,
    sq_fwd_rob,
    sq_fwd_committed,
    sq_fwd_offv,
    sq_fwd_word,
    sq_fwd_lane,
    sq_fwd_mask0,
    sq_fwd_mask1,
    sq_fwd_pav0,
    sq_fwd_pav1,
    sq_fwd_frame0,
    sq_fwd_frame1,
    sq_fwd_datav,
    sq_fwd_data,
    sq_fwd_younger,

    hit_s3,
    index_s3,
    rob_s3,
    atomic_s3,
    cover_s3,
    datav_s3,
    committed_s3,
    data_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;

  input wire clk;
  input wire rst_n;

  input wire ld_valid_s2;
  input wire [LK_TID_W-1:0] ld_thread_s2;
  input wire [LK_ROB_W-1:0] ld_rob_s2;
  input wire [WORD_IDX_W-1:0] ld_word_s2;
  input wire [LK_WORD_BYTES-1:0] ld_mask_s2;
  input wire [LK_PPN_W-1:0] ld_frame_s3;

  input wire [N-1:0] sq_fwd_valid;
  input wire [N*LK_TID_W-1:0] sq_fwd_thread;
  input wire [N*LK_KIND_W-1:0] sq_fwd_kind;
  input wire [N*LK_ROB_W-1:0] sq_fwd_rob;
  input wire [N-1:0] sq_fwd_committed;
  input wire [N-1:0] sq_fwd_offv;
  input wire [N*WORD_IDX_W-1:0] sq_fwd_word;
  input wire [N*LK_WORD_OFF_W-1:0] sq_fwd_lane;
  input wire [N*LK_WORD_BYTES-1:0] sq_fwd_mask0;
  input wire [N*LK_WORD_BYTES-1:0] sq_fwd_mask1;
  input wire [N-1:0] sq_fwd_pav0;
  input wire [N-1:0] sq_fwd_pav1;
  input wire [N*LK_PPN_W-1:0] sq_fwd_frame0;
  input wire [N*LK_PPN_W-1:0] sq_fwd_frame1;
  input wire [N-1:0] sq_fwd_datav;
  input wire [N*LK_XLEN-1:0] sq_fwd_data;
  input wire [N*N-1:0] sq_fwd_younger;

  output wire hit_s3;
  output reg [IW-1:0] index_s3;
  output reg [LK_ROB_W-1:0] rob_s3;
  output reg atomic_s3;
  output reg cover_s3;
  output reg datav_s3;
  output reg committed_s3;
  output reg [LK_XLEN-1:0] data_s3;

  genvar entry;
  integer bit_index;

  // STAGE 2 CANDIDATES
  wire [WORD_IDX_W-1:0] ld_word_below;
  wire [N-1:0] candidate;
  wire [N-1:0] half_match;
  wire [N-1:0] covers;

  assign ld_word_below = ld_word_s2 - 1'b1;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_stage2
      wire store_older;
      wire [LK_KIND_W-1:0] kind;
      wire [LK_WORD_BYTES-1:0] overlap0;
      wire [LK_WORD_BYTES-1:0] overlap1;
      wire match0;
      wire match1;
      wire memory_op;

      assign store_older = lk_rob_older(sq_fwd_rob[entry*LK_ROB_W+:LK_ROB_W], ld_rob_s2);
      assign kind = sq_fwd_kind[entry*LK_KIND_W+:LK_KIND_W];
      assign memory_op = (kind == LK_KIND_STORE) || (kind == LK_KIND_LR) ||
          (kind == LK_KIND_SC) || (kind == LK_KIND_AMO);
      assign overlap0 = sq_fwd_mask0[entry*LK_WORD_BYTES+:LK_WORD_BYTES] & ld_mask_s2;
      assign overlap1 = sq_fwd_mask1[entry*LK_WORD_BYTES+:LK_WORD_BYTES] & ld_mask_s2;
      assign match0 = (sq_fwd_word[entry*WORD_IDX_W+:WORD_IDX_W] == ld_word_s2) && (|overlap0);
      assign match1 = (sq_fwd_word[entry*WORD_IDX_W+:WORD_IDX_W] == ld_word_below) && (|overlap1);

      // A committed store is older than the load whatever its ROB id, which the core may
      // already have reused.
      assign candidate[entry] = ld_valid_s2 && sq_fwd_valid[entry] && sq_fwd_offv[entry] &&
          (sq_fwd_thread[entry*LK_TID_W+:LK_TID_W] == ld_thread_s2) && memory_op &&
          (sq_fwd_committed[entry] || store_older) && (match0 || match1);
      assign half_match[entry] = match1;
      assign covers[entry] = match1 ? (overlap1 == ld_mask_s2) : (overlap0 == ld_mask_s2);
    end
  endgenerate

  // STAGE 2 REGISTERS
  reg [N-1:0] candidate_q;
  reg [N-1:0] half_q;
  reg [N-1:0] covers_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) candidate_q <= {N{1'b0}};
    else candidate_q <= candidate;
  end

  always @(posedge clk) begin
    half_q   <= half_match;
    covers_q <= covers;
  end

  // STAGE 3 CONFIRM
  wire [N-1:0] confirmed;
  wire [N-1:0] youngest;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_confirm
      wire [LK_PPN_W-1:0] frame;
      wire pa_valid;

      assign frame = half_q[entry] ? sq_fwd_frame1[entry*LK_PPN_W+:LK_PPN_W] :
          sq_fwd_frame0[entry*LK_PPN_W+:LK_PPN_W];
      assign pa_valid = half_q[entry] ? sq_fwd_pav1[entry] : sq_fwd_pav0[entry];
      assign confirmed[entry] = candidate_q[entry] && pa_valid && (frame == ld_frame_s3);
    end
  endgenerate

  // YOUNGEST CONFIRMED
  // Entry i loses when a confirmed j is younger, bit j*N+i of the matrix.
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_youngest
      wire [N-1:0] younger_than_entry;
      genvar other;
      for (other = 0; other < N; other = other + 1) begin : g_column
        assign younger_than_entry[other] = sq_fwd_younger[other*N+entry];
      end
      assign youngest[entry] = confirmed[entry] && !(|(confirmed & younger_than_entry));
    end
  endgenerate

  assign hit_s3 = |confirmed;

  // SELECTED STORE
  reg [LK_WORD_OFF_W-1:0] lane;
  reg [LK_XLEN-1:0] raw;
  reg [LK_WORD_OFF_W-1:0] source_byte;

  always @(*) begin
    index_s3 = {IW{1'b0}};
    rob_s3 = {LK_ROB_W{1'b0}};
    atomic_s3 = 1'b0;
    cover_s3 = 1'b0;
    datav_s3 = 1'b0;
    committed_s3 = 1'b0;
    lane = {LK_WORD_OFF_W{1'b0}};
    raw = {LK_XLEN{1'b0}};
    for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
      if (youngest[bit_index]) begin
        index_s3 = index_s3 | bit_index[IW-1:0];
        rob_s3 = rob_s3 | sq_fwd_rob[bit_index*LK_ROB_W+:LK_ROB_W];
        atomic_s3 = atomic_s3 | (sq_fwd_kind[bit_index*LK_KIND_W+:LK_KIND_W] != LK_KIND_STORE);
        cover_s3 = cover_s3 | covers_q[bit_index];
        datav_s3 = datav_s3 | sq_fwd_datav[bit_index];
        committed_s3 = committed_s3 | sq_fwd_committed[bit_index];
        lane = lane | sq_fwd_lane[bit_index*LK_WORD_OFF_W+:LK_WORD_OFF_W];
        raw = raw | sq_fwd_data[bit_index*LK_XLEN+:LK_XLEN];
      end
    end
  end

  // Lane j takes store byte (j - lane) mod 8.
  always @(*) begin
    for (bit_index = 0; bit_index < LK_WORD_BYTES; bit_index = bit_index + 1) begin
      source_byte = bit_index[LK_WORD_OFF_W-1:0] - lane;
      data_s3[8*bit_index+:8] = raw[8*source_byte+:8];
    end
  end

endmodule

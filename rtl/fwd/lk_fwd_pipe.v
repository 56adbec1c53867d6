// Forwarding for one load pipe.
module lk_fwd_pipe #(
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

    sb_fwd_valid,
    sb_fwd_thread,
    sb_fwd_line,
    sb_fwd_mask,
    sb_fwd_data,
    sb_fwd_atomic,
    sb_fwd_rob,
    sb_fwd_younger,

    fwd_valid_s4,
    fwd_outcome_s4,
    fwd_reason_s4,
    fwd_sq_s4,
    fwd_rob_s4,
    fwd_committed_s4,
    fwd_word_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;
  localparam B = LK_SB_ENTRIES;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam LINE_BITS = 8 * LK_LINE_BYTES;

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

  input wire [B-1:0] sb_fwd_valid;
  input wire [B*LK_TID_W-1:0] sb_fwd_thread;
  input wire [B*LK_LINE_W-1:0] sb_fwd_line;
  input wire [B*LK_LINE_BYTES-1:0] sb_fwd_mask;
  input wire [B*LINE_BITS-1:0] sb_fwd_data;
  input wire [B-1:0] sb_fwd_atomic;
  input wire [B*LK_ROB_W-1:0] sb_fwd_rob;
  input wire [B*B-1:0] sb_fwd_younger;

  output reg fwd_valid_s4;
  output reg [LK_OUTCOME_W-1:0] fwd_outcome_s4;
  output reg [LK_REASON_W-1:0] fwd_reason_s4;
  output reg [IW-1:0] fwd_sq_s4;
  output reg [LK_ROB_W-1:0] fwd_rob_s4;
  output reg fwd_committed_s4;  // the deciding SQ store had committed
  output reg [LK_XLEN-1:0] fwd_word_s4;

  integer byte_index;

  // STAGE 3 ACCESS
  reg valid_s3;
  reg [LK_TID_W-1:0] thread_s3;
  reg [WORD_IDX_W-1:0] word_s3;
  reg [LK_WORD_BYTES-1:0] mask_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= ld_valid_s2;
  end

  always @(posedge clk) begin
    thread_s3 <= ld_thread_s2;
    word_s3   <= ld_word_s2;
    mask_s3   <= ld_mask_s2;
  end

  // SEARCHES
  wire sq_hit;
  wire [IW-1:0] sq_index;
  wire [LK_ROB_W-1:0] sq_rob;
  wire sq_atomic;
  wire sq_cover;
  wire sq_datav;
  wire sq_committed;
  wire [LK_XLEN-1:0] sq_data;
  wire sb_hit;
  wire [LK_ROB_W-1:0] sb_rob;
  wire sb_atomic;
  wire sb_cover;
  wire [LK_XLEN-1:0] sb_data;

  lk_fwd_sq_search #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sq_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .ld_valid_s2     (ld_valid_s2),
      .ld_thread_s2    (ld_thread_s2),
      .ld_rob_s2       (ld_rob_s2),
      .ld_word_s2      (ld_word_s2),
      .ld_mask_s2      (ld_mask_s2),
      .ld_frame_s3     (ld_frame_s3),
      .sq_fwd_valid    (sq_fwd_valid),
      .sq_fwd_thread   (sq_fwd_thread),
      .sq_fwd_kind     (sq_fwd_kind),
      .sq_fwd_rob      (sq_fwd_rob),
      .sq_fwd_committed(sq_fwd_committed),
      .sq_fwd_offv     (sq_fwd_offv),
      .sq_fwd_word     (sq_fwd_word),
      .sq_fwd_lane     (sq_fwd_lane),
      .sq_fwd_mask0    (sq_fwd_mask0),
      .sq_fwd_mask1    (sq_fwd_mask1),
      .sq_fwd_pav0     (sq_fwd_pav0),
      .sq_fwd_pav1     (sq_fwd_pav1),
      .sq_fwd_frame0   (sq_fwd_frame0),
      .sq_fwd_frame1   (sq_fwd_frame1),
      .sq_fwd_datav    (sq_fwd_datav),
      .sq_fwd_data     (sq_fwd_data),
      .sq_fwd_younger  (sq_fwd_younger),
      .hit_s3          (sq_hit),
      .index_s3        (sq_index),
      .rob_s3          (sq_rob),
      .atomic_s3       (sq_atomic),
      .cover_s3        (sq_cover),
      .datav_s3        (sq_datav),
      .committed_s3    (sq_committed),
      .data_s3         (sq_data)
  );

  lk_fwd_sb_search u_sb_search (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_valid_s2   (ld_valid_s2),
      .ld_thread_s2  (ld_thread_s2),
      .ld_word_s2    (ld_word_s2),
      .ld_mask_s2    (ld_mask_s2),
      .ld_thread_s3  (thread_s3),
      .ld_word_s3    (word_s3),
      .ld_mask_s3    (mask_s3),
      .ld_frame_s3   (ld_frame_s3),
      .sb_fwd_valid  (sb_fwd_valid),
      .sb_fwd_thread (sb_fwd_thread),
      .sb_fwd_line   (sb_fwd_line),
      .sb_fwd_mask   (sb_fwd_mask),
      .sb_fwd_data   (sb_fwd_data),
      .sb_fwd_atomic (sb_fwd_atomic),
      .sb_fwd_rob    (sb_fwd_rob),
      .sb_fwd_younger(sb_fwd_younger),
      .hit_s3        (sb_hit),
      .rob_s3        (sb_rob),
      .atomic_s3     (sb_atomic),
      .cover_s3      (sb_cover),
      .data_s3       (sb_data)
  );

  // OUTCOME
  reg [LK_OUTCOME_W-1:0] outcome;
  reg [LK_REASON_W-1:0] reason;
  reg [IW-1:0] sq_index_out;
  reg [LK_ROB_W-1:0] rob_out;
  reg [LK_XLEN-1:0] word;
  reg [LK_XLEN-1:0] byte_mask;

  always @(*) begin
    for (byte_index = 0; byte_index < LK_WORD_BYTES; byte_index = byte_index + 1) begin
      byte_mask[8*byte_index+:8] = {8{mask_s3[byte_index]}};
    end
  end

  always @(*) begin
    outcome = LK_OUT_HIT;
    reason = {LK_REASON_W{1'b0}};
    sq_index_out = {IW{1'b0}};
    rob_out = {LK_ROB_W{1'b0}};
    word = {LK_XLEN{1'b0}};
    if (sq_hit) begin
      sq_index_out = sq_index;
      rob_out = sq_rob;
      if (sq_atomic) begin
        outcome = LK_OUT_REPLAY;
        reason  = LK_RPL_ATOMIC;
      end else if (!sq_cover) begin
        outcome = LK_OUT_REPLAY;
        reason  = LK_RPL_PARTIAL;
      end else if (!sq_datav) begin
        outcome = LK_OUT_REPLAY;
        reason  = LK_RPL_STDATA;
      end else begin
        outcome = LK_OUT_FWD_SQ;
        word    = sq_data & byte_mask;
      end
    end else if (sb_hit) begin
      rob_out = sb_rob;
      if (sb_atomic) begin
        outcome = LK_OUT_REPLAY;
        reason  = LK_RPL_ATOMIC;
      end else if (!sb_cover) begin
        outcome = LK_OUT_REPLAY;
        reason  = LK_RPL_PARTIAL;
      end else begin
        outcome = LK_OUT_FWD_SB;
        word    = sb_data & byte_mask;
      end
    end
  end

  // STAGE 4 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_s4   <= 1'b0;
      fwd_outcome_s4 <= LK_OUT_HIT;
      fwd_reason_s4  <= {LK_REASON_W{1'b0}};
    end else begin
      fwd_valid_s4   <= valid_s3;
      fwd_outcome_s4 <= outcome;
      fwd_reason_s4  <= reason;
    end
  end

  always @(posedge clk) begin
    fwd_sq_s4        <= sq_index_out;
    fwd_rob_s4       <= rob_out;
    fwd_committed_s4 <= sq_hit && sq_committed;
    fwd_word_s4      <= word;
  end

endmodule

// Store-to-load forwarding for both load pipes.
module lk_fwd #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    fwd_ld_valid_s2,
    fwd_ld_thread_s2,
    fwd_ld_rob_s2,
    fwd_ld_word_s2,
    fwd_ld_mask_s2,
    fwd_ld_frame_s3,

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
  localparam P = LK_LD_PIPES;
  localparam WORD_IDX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam LINE_BITS = 8 * LK_LINE_BYTES;

  input wire clk;
  input wire rst_n;

  // LOAD ACCESSES
  input wire [P-1:0] fwd_ld_valid_s2;
  input wire [P*LK_TID_W-1:0] fwd_ld_thread_s2;
  input wire [P*LK_ROB_W-1:0] fwd_ld_rob_s2;
  input wire [P*WORD_IDX_W-1:0] fwd_ld_word_s2;
  input wire [P*LK_WORD_BYTES-1:0] fwd_ld_mask_s2;
  input wire [P*LK_PPN_W-1:0] fwd_ld_frame_s3;

  // STORE QUEUE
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

  // STORE BUFFER
  input wire [B-1:0] sb_fwd_valid;
  input wire [B*LK_TID_W-1:0] sb_fwd_thread;
  input wire [B*LK_LINE_W-1:0] sb_fwd_line;
  input wire [B*LK_LINE_BYTES-1:0] sb_fwd_mask;
  input wire [B*LINE_BITS-1:0] sb_fwd_data;
  input wire [B-1:0] sb_fwd_atomic;
  input wire [B*LK_ROB_W-1:0] sb_fwd_rob;
  input wire [B*B-1:0] sb_fwd_younger;

  // RESULTS
  output wire [P-1:0] fwd_valid_s4;
  output wire [P*LK_OUTCOME_W-1:0] fwd_outcome_s4;
  output wire [P*LK_REASON_W-1:0] fwd_reason_s4;
  output wire [P*IW-1:0] fwd_sq_s4;
  output wire [P*LK_ROB_W-1:0] fwd_rob_s4;
  output wire [P-1:0] fwd_committed_s4;
  output wire [P*LK_XLEN-1:0] fwd_word_s4;

  genvar pipe;

  generate
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin : g_pipe
      lk_fwd_pipe #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_pipe (
          .clk             (clk),
          .rst_n           (rst_n),
          .ld_valid_s2     (fwd_ld_valid_s2[pipe]),
          .ld_thread_s2    (fwd_ld_thread_s2[pipe*LK_TID_W+:LK_TID_W]),
          .ld_rob_s2       (fwd_ld_rob_s2[pipe*LK_ROB_W+:LK_ROB_W]),
          .ld_word_s2      (fwd_ld_word_s2[pipe*WORD_IDX_W+:WORD_IDX_W]),
          .ld_mask_s2      (fwd_ld_mask_s2[pipe*LK_WORD_BYTES+:LK_WORD_BYTES]),
          .ld_frame_s3     (fwd_ld_frame_s3[pipe*LK_PPN_W+:LK_PPN_W]),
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
          .sb_fwd_valid    (sb_fwd_valid),
          .sb_fwd_thread   (sb_fwd_thread),
          .sb_fwd_line     (sb_fwd_line),
          .sb_fwd_mask     (sb_fwd_mask),
          .sb_fwd_data     (sb_fwd_data),
          .sb_fwd_atomic   (sb_fwd_atomic),
          .sb_fwd_rob      (sb_fwd_rob),
          .sb_fwd_younger  (sb_fwd_younger),
          .fwd_valid_s4    (fwd_valid_s4[pipe]),
          .fwd_outcome_s4  (fwd_outcome_s4[pipe*LK_OUTCOME_W+:LK_OUTCOME_W]),
          .fwd_reason_s4   (fwd_reason_s4[pipe*LK_REASON_W+:LK_REASON_W]),
          .fwd_sq_s4       (fwd_sq_s4[pipe*IW+:IW]),
          .fwd_rob_s4      (fwd_rob_s4[pipe*LK_ROB_W+:LK_ROB_W]),
          .fwd_committed_s4(fwd_committed_s4[pipe]),
          .fwd_word_s4     (fwd_word_s4[pipe*LK_XLEN+:LK_XLEN])
      );
    end
  endgenerate

endmodule

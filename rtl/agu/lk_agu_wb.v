// Stage 4 outcome, split merge, writeback and replay insert of one load pipe.
module lk_agu_wb #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,

    valid_s4,
    thread_s4,
    rob_s4,
    lq_s4,
    epoch_s4,
    va_s4,
    addr_s4,
    size_s4,
    signed_s4,
    split_s4,
    half_s4,
    miss_s4,
    fault_s4,
    cause_s4,
    probe_s4,
    probe_slot_s4,

    fwd_valid_s4,
    fwd_outcome_s4,
    fwd_reason_s4,
    fwd_sq_s4,
    fwd_rob_s4,
    fwd_word_s4,

    dc_ld_replay_s4,
    dc_ld_reason_s4,
    dc_ld_mshr_s4,
    dc_ld_word_s4,

    wb_valid,
    wb_thread,
    wb_lq,
    wb_rob,
    wb_data,
    wb_outcome,
    wb_fwd_sq,
    wb_reason,
    wb_cause,
    wb_tval,

    agu_s4_valid,
    agu_s4_lq,
    agu_s4_epoch,
    agu_s4_half,
    agu_s4_exec,
    agu_s4_fwd_sq,
    agu_s4_fwd_rob,
    agu_s4_fwd_sb,

    ins_valid_s4,
    ins_thread_s4,
    ins_rob_s4,
    ins_lq_s4,
    ins_epoch_s4,
    ins_reason_s4,
    ins_event_s4,
    ins_va_s4,
    ins_size_s4,
    ins_signed_s4,
    ins_split_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);

  input wire clk;

  // STAGE 4 REGISTERS OF THE PIPE
  input wire valid_s4;
  input wire [LK_TID_W-1:0] thread_s4;
  input wire [LK_ROB_W-1:0] rob_s4;
  input wire [IW-1:0] lq_s4;
  input wire epoch_s4;
  input wire [LK_XLEN-1:0] va_s4;
  input wire [LK_WORD_OFF_W-1:0] addr_s4;
  input wire [LK_SIZE_W-1:0] size_s4;
  input wire signed_s4;
  input wire split_s4;
  input wire half_s4;
  input wire miss_s4;
  input wire fault_s4;
  input wire [LK_CAUSE_W-1:0] cause_s4;
  input wire probe_s4;
  input wire [SLOT_W-1:0] probe_slot_s4;

  // FORWARDING RESULT
  input wire fwd_valid_s4;
  input wire [LK_OUTCOME_W-1:0] fwd_outcome_s4;
  input wire [LK_REASON_W-1:0] fwd_reason_s4;
  input wire [JW-1:0] fwd_sq_s4;
  input wire [LK_ROB_W-1:0] fwd_rob_s4;
  input wire [LK_XLEN-1:0] fwd_word_s4;

  // L1 RESULT
  input wire dc_ld_replay_s4;
  input wire [LK_REASON_W-1:0] dc_ld_reason_s4;
  input wire [LK_MSHR_IDX_W-1:0] dc_ld_mshr_s4;
  input wire [LK_XLEN-1:0] dc_ld_word_s4;

  // WRITEBACK
  output wire wb_valid;
  output wire [LK_TID_W-1:0] wb_thread;
  output wire [IW-1:0] wb_lq;
  output wire [LK_ROB_W-1:0] wb_rob;
  output wire [LK_XLEN-1:0] wb_data;
  output reg [LK_OUTCOME_W-1:0] wb_outcome;
  output reg [JW-1:0] wb_fwd_sq;
  output reg [LK_REASON_W-1:0] wb_reason;
  output reg [LK_CAUSE_W-1:0] wb_cause;
  output reg [LK_XLEN-1:0] wb_tval;

  // LQ STAGE 4 WRITE
  output wire agu_s4_valid;
  output wire [IW-1:0] agu_s4_lq;
  output wire agu_s4_epoch;
  output wire agu_s4_half;
  output wire agu_s4_exec;
  output wire agu_s4_fwd_sq;
  output wire [LK_ROB_W-1:0] agu_s4_fwd_rob;
  output wire agu_s4_fwd_sb;

  // REPLAY INSERT
  output wire ins_valid_s4;
  output wire [LK_TID_W-1:0] ins_thread_s4;
  output wire [LK_ROB_W-1:0] ins_rob_s4;
  output wire [IW-1:0] ins_lq_s4;
  output wire ins_epoch_s4;
  output wire [LK_REASON_W-1:0] ins_reason_s4;
  output wire [LK_ROB_W-1:0] ins_event_s4;
  output wire [LK_VA_W-1:0] ins_va_s4;
  output wire [LK_SIZE_W-1:0] ins_size_s4;
  output wire ins_signed_s4;
  output wire ins_split_s4;

  // HALF RESULT
  wire fwd_replay = fwd_valid_s4 && fwd_outcome_s4 == LK_OUT_REPLAY;
  wire fwd_sq = fwd_valid_s4 && fwd_outcome_s4 == LK_OUT_FWD_SQ;
  wire fwd_sb = fwd_valid_s4 && fwd_outcome_s4 == LK_OUT_FWD_SB;
  wire fwd_data = fwd_sq || fwd_sb;

  reg half_replay;
  reg [LK_REASON_W-1:0] half_reason;
  reg [LK_ROB_W-1:0] half_event;

  always @(*) begin
    half_replay = 1'b1;
    half_reason = LK_RPL_BANK;
    half_event  = {LK_ROB_W{1'b0}};
    if (miss_s4) begin
      half_reason = LK_RPL_TLB;
    end else if (probe_s4) begin
      half_reason = LK_RPL_PROBE;
      half_event  = {{(LK_ROB_W - SLOT_W) {1'b0}}, probe_slot_s4};
    end else if (fwd_replay) begin
      half_reason = fwd_reason_s4;
      half_event  = fwd_rob_s4;
    end else if (fwd_data) begin
      half_replay = 1'b0;
    end else if (dc_ld_replay_s4) begin
      half_reason = dc_ld_reason_s4;
      if (dc_ld_reason_s4 == LK_RPL_MISS)
        half_event = {{(LK_ROB_W - LK_MSHR_IDX_W) {1'b0}}, dc_ld_mshr_s4};
    end else begin
      half_replay = 1'b0;
    end
    if (fault_s4) half_replay = 1'b0;
  end

  wire half_except = fault_s4;
  wire half_exec = !half_except && !half_replay;
  wire [LK_XLEN-1:0] half_word = fwd_data ? fwd_word_s4 : dc_ld_word_s4;

  // LOWER HALF HOLD
  // The upper half of a split always follows its lower half in this pipe, one
  // cycle behind.
  reg lower_except_q;
  reg [LK_CAUSE_W-1:0] lower_cause_q;
  reg lower_replay_q;
  reg [LK_REASON_W-1:0] lower_reason_q;
  reg [LK_ROB_W-1:0] lower_event_q;
  reg lower_fwd_sq_q;
  reg lower_fwd_sb_q;
  reg [JW-1:0] lower_sq_q;
  reg [LK_XLEN-1:0] lower_va_q;
  reg [LK_XLEN-1:0] lower_word_q;

  always @(posedge clk) begin
    if (valid_s4 && split_s4 && !half_s4) begin
      lower_except_q <= half_except;
      lower_cause_q <= cause_s4;
      lower_replay_q <= half_replay;
      lower_reason_q <= half_reason;
      lower_event_q <= half_event;
      lower_fwd_sq_q <= fwd_sq && half_exec;
      lower_fwd_sb_q <= fwd_sb && half_exec;
      lower_sq_q <= fwd_sq_s4;
      lower_va_q <= va_s4;
      lower_word_q <= half_word;
    end
  end

  // LOAD RESULT
  wire final_access = valid_s4 && (!split_s4 || half_s4);
  wire upper_fwd_sq = fwd_sq && half_exec;
  wire upper_fwd_sb = fwd_sb && half_exec;

  reg load_replay;
  reg [LK_ROB_W-1:0] load_event;

  always @(*) begin
    wb_outcome = LK_OUT_HIT;
    wb_reason = {LK_REASON_W{1'b0}};
    wb_cause = {LK_CAUSE_W{1'b0}};
    wb_tval = {LK_XLEN{1'b0}};
    wb_fwd_sq = {JW{1'b0}};
    load_replay = 1'b0;
    load_event = {LK_ROB_W{1'b0}};
    if (split_s4 && lower_except_q) begin
      wb_outcome = LK_OUT_EXCEPT;
      wb_cause = lower_cause_q;
      wb_tval = lower_va_q;
    end else if (split_s4 && lower_replay_q) begin
      wb_outcome  = LK_OUT_REPLAY;
      wb_reason   = lower_reason_q;
      load_replay = 1'b1;
      load_event  = lower_event_q;
    end else if (half_except) begin
      wb_outcome = LK_OUT_EXCEPT;
      wb_cause = cause_s4;
      wb_tval = va_s4;
    end else if (half_replay) begin
      wb_outcome  = LK_OUT_REPLAY;
      wb_reason   = half_reason;
      load_replay = 1'b1;
      load_event  = half_event;
    end else if (split_s4 && lower_fwd_sq_q) begin
      wb_outcome = LK_OUT_FWD_SQ;
      wb_fwd_sq  = lower_sq_q;
    end else if (upper_fwd_sq) begin
      wb_outcome = LK_OUT_FWD_SQ;
      wb_fwd_sq  = fwd_sq_s4;
    end else if ((split_s4 && lower_fwd_sb_q) || upper_fwd_sb) begin
      wb_outcome = LK_OUT_FWD_SB;
    end
  end

  // ALIGN AND EXTEND
  wire [2*LK_XLEN-1:0] window = split_s4 ? {half_word, lower_word_q} : {{LK_XLEN{1'b0}}, half_word};

  lk_fwd_extract u_extract (
      .window     (window),
      .addr       (addr_s4),
      .size       (size_s4),
      .signed_load(signed_s4),
      .value      (wb_data)
  );

  assign wb_valid = final_access;
  assign wb_thread = thread_s4;
  assign wb_lq = lq_s4;
  assign wb_rob = rob_s4;

  // LQ STAGE 4 WRITE
  // The upper half of a split is written as executed only when the whole load takes its data,
  // because a replay discards the lower half's result and the LQ must not count either half as
  // read across it.
  wire lower_failed = split_s4 && half_s4 && (lower_replay_q || lower_except_q);
  wire lq_exec = half_exec && !lower_failed;

  assign agu_s4_valid = valid_s4;
  assign agu_s4_lq = lq_s4;
  assign agu_s4_epoch = epoch_s4;
  assign agu_s4_half = half_s4;
  assign agu_s4_exec = lq_exec;
  assign agu_s4_fwd_sq = fwd_sq && lq_exec;
  assign agu_s4_fwd_rob = fwd_rob_s4;
  assign agu_s4_fwd_sb = fwd_sb && lq_exec;

  // REPLAY INSERT
  assign ins_valid_s4 = final_access && load_replay;
  assign ins_thread_s4 = thread_s4;
  assign ins_rob_s4 = rob_s4;
  assign ins_lq_s4 = lq_s4;
  assign ins_epoch_s4 = epoch_s4;
  assign ins_reason_s4 = wb_reason;
  assign ins_va_s4 = split_s4 ? lower_va_q[LK_VA_W-1:0] : va_s4[LK_VA_W-1:0];
  assign ins_size_s4 = size_s4;
  assign ins_signed_s4 = signed_s4;
  assign ins_split_s4 = split_s4;
  assign ins_event_s4 = load_event;

endmodule

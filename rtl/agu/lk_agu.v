// Address generation and pipe control for the two load pipes and the store pipes.
module lk_agu #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    ld_valid,
    ld_thread,
    ld_lq,
    ld_base,
    ld_offset,
    ld_size,
    ld_signed,
    ld_ready,
    sta_valid,
    sta_thread,
    sta_sq,
    sta_base,
    sta_offset,
    sta_size,
    sta_ready,
    std_valid,
    std_thread,
    std_ready,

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
    stc_valid,
    stc_thread,
    stc_sq,
    stc_rob,
    stc_except,
    stc_cause,
    stc_tval,

    kill_valid,
    kill_rob,
    rpl_rei_valid,
    rpl_rei_thread,
    rpl_rei_rob,
    rpl_rei_lq,
    rpl_rei_epoch,
    rpl_rei_va,
    rpl_rei_size,
    rpl_rei_signed,
    rpl_rei_split,
    agu_rei_ready,
    rpl_credit,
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
    ins_split_s4,

    thr_active,
    dc_mshr_count,

    lq_epoch,
    lq_rob,
    lq_rei_valid,
    lq_rei_thread,
    lq_rei_lq,
    lq_rei_epoch,
    lq_rei_rob,
    lq_rei_va,
    lq_rei_size,
    lq_rei_signed,
    lq_rei_split,
    agu_lq_rei_ready,
    agu_s2_valid,
    agu_s2_lq,
    agu_s2_epoch,
    agu_s2_half,
    agu_s2_word,
    agu_s2_mask,
    agu_s2_va,
    agu_s2_size,
    agu_s2_signed,
    agu_s2_split,
    agu_s4_valid,
    agu_s4_lq,
    agu_s4_epoch,
    agu_s4_half,
    agu_s4_exec,
    agu_s4_fwd_sq,
    agu_s4_fwd_rob,
    agu_s4_fwd_sb,
    agu_snap_valid,
    agu_snap_lq,
    agu_snap_half,

    sq_fwd_kind,
    sq_fwd_rob,
    sta_s1_valid,
    sta_s1_sq,
    sta_s1_va,
    sta_s1_size,
    sta_s2_valid,
    sta_s2_sq,
    sta_s2_half,
    sta_s2_miss,
    sta_s2_fault,
    sta_s2_frame,
    sq_rei_valid,
    sq_rei_thread,
    sq_rei_sq,
    sq_rei_va,
    sq_rei_size,
    sq_rei_ready,
    sq_std_ready,
    agu_std_valid,

    tlb_lookup_valid_s2,
    tlb_lookup_thread_s2,
    tlb_lookup_va_s2,
    tlb_lookup_read_s2,
    tlb_lookup_write_s2,
    tlb_pa_s2,
    tlb_hit_s2,
    tlb_miss_s2,
    tlb_fault_s2,
    tlb_cause_s2,

    fwd_ld_valid_s2,
    fwd_ld_thread_s2,
    fwd_ld_rob_s2,
    fwd_ld_word_s2,
    fwd_ld_mask_s2,
    fwd_ld_frame_s3,
    fwd_valid_s4,
    fwd_outcome_s4,
    fwd_reason_s4,
    fwd_sq_s4,
    fwd_rob_s4,
    fwd_committed_s4,
    fwd_word_s4,

    dc_ld_valid_s1,
    dc_ld_index_s1,
    dc_ld_valid_s2,
    dc_ld_thread_s2,
    dc_ld_pa_s2,
    dc_ld_xlat_s2,
    dc_ld_hit_s3,
    dc_ld_replay_s4,
    dc_ld_reason_s4,
    dc_ld_mshr_s4,
    dc_ld_word_s4,

    agu_flt_valid_s3,
    agu_flt_thread_s3,
    agu_flt_lq_s3,
    agu_flt_epoch_s3,
    agu_flt_half_s3,
    agu_flt_line_s3,
    dis_probe_replay_s3,
    dis_probe_slot_s3,
    agu_sta_valid_s3,
    agu_sta_thread_s3,
    agu_sta_rob_s3,
    agu_sta_sq_s3,
    agu_sta_half_s3,
    agu_sta_word_s3,
    agu_sta_mask_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam PORTS = LK_TLB_PORTS;
  localparam STA_PORT = 2;
  localparam CW = LK_RPL_IDX_W + 1;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam INDEX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam SNAP_LANES = 2 * P;

  input wire clk;
  input wire rst_n;

  // CORE ISSUE
  input wire [P-1:0] ld_valid;
  input wire [P*LK_TID_W-1:0] ld_thread;
  input wire [P*IW-1:0] ld_lq;
  input wire [P*LK_XLEN-1:0] ld_base;
  input wire [P*LK_OFFSET_W-1:0] ld_offset;
  input wire [P*LK_SIZE_W-1:0] ld_size;
  input wire [P-1:0] ld_signed;
  output wire [P*T-1:0] ld_ready;  // pipe-major
  input wire sta_valid;
  input wire [LK_TID_W-1:0] sta_thread;
  input wire [JW-1:0] sta_sq;
  input wire [LK_XLEN-1:0] sta_base;
  input wire [LK_OFFSET_W-1:0] sta_offset;
  input wire [LK_SIZE_W-1:0] sta_size;
  output wire [T-1:0] sta_ready;
  input wire std_valid;
  input wire [LK_TID_W-1:0] std_thread;
  output wire [T-1:0] std_ready;

  // WRITEBACK AND STORE COMPLETE
  output wire [P-1:0] wb_valid;
  output wire [P*LK_TID_W-1:0] wb_thread;
  output wire [P*IW-1:0] wb_lq;
  output wire [P*LK_ROB_W-1:0] wb_rob;
  output wire [P*LK_XLEN-1:0] wb_data;
  output wire [P*LK_OUTCOME_W-1:0] wb_outcome;
  output wire [P*JW-1:0] wb_fwd_sq;
  output wire [P*LK_REASON_W-1:0] wb_reason;
  output wire [P*LK_CAUSE_W-1:0] wb_cause;
  output wire [P*LK_XLEN-1:0] wb_tval;
  output wire stc_valid;
  output wire [LK_TID_W-1:0] stc_thread;
  output wire [JW-1:0] stc_sq;
  output wire [LK_ROB_W-1:0] stc_rob;
  output wire stc_except;
  output wire [LK_CAUSE_W-1:0] stc_cause;
  output wire [LK_XLEN-1:0] stc_tval;

  // FLUSH CONTROLLER AND REPLAY QUEUE
  input wire [T-1:0] kill_valid;
  input wire [T*LK_ROB_W-1:0] kill_rob;
  input wire [P-1:0] rpl_rei_valid;
  input wire [P*LK_TID_W-1:0] rpl_rei_thread;
  input wire [P*LK_ROB_W-1:0] rpl_rei_rob;
  input wire [P*IW-1:0] rpl_rei_lq;
  input wire [P-1:0] rpl_rei_epoch;
  input wire [P*LK_VA_W-1:0] rpl_rei_va;
  input wire [P*LK_SIZE_W-1:0] rpl_rei_size;
  input wire [P-1:0] rpl_rei_signed;
  input wire [P-1:0] rpl_rei_split;
  output wire [P-1:0] agu_rei_ready;
  input wire [T*CW-1:0] rpl_credit;
  output wire [P-1:0] ins_valid_s4;
  output wire [P*LK_TID_W-1:0] ins_thread_s4;
  output wire [P*LK_ROB_W-1:0] ins_rob_s4;
  output wire [P*IW-1:0] ins_lq_s4;
  output wire [P-1:0] ins_epoch_s4;
  output wire [P*LK_REASON_W-1:0] ins_reason_s4;
  output wire [P*LK_ROB_W-1:0] ins_event_s4;
  output wire [P*LK_VA_W-1:0] ins_va_s4;
  output wire [P*LK_SIZE_W-1:0] ins_size_s4;
  output wire [P-1:0] ins_signed_s4;
  output wire [P-1:0] ins_split_s4;

  // ALLOCATION AND L1 COUNTS
  input wire [T-1:0] thr_active;
  input wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;

  // LOAD QUEUE
  input wire [LQ_ENTRIES-1:0] lq_epoch;
  input wire [LQ_ENTRIES*LK_ROB_W-1:0] lq_rob;
  input wire lq_rei_valid;
  input wire [LK_TID_W-1:0] lq_rei_thread;
  input wire [IW-1:0] lq_rei_lq;
  input wire lq_rei_epoch;
  input wire [LK_ROB_W-1:0] lq_rei_rob;
  input wire [LK_VA_W-1:0] lq_rei_va;
  input wire [LK_SIZE_W-1:0] lq_rei_size;
  input wire lq_rei_signed;
  input wire lq_rei_split;
  output wire agu_lq_rei_ready;
  output wire [P-1:0] agu_s2_valid;
  output wire [P*IW-1:0] agu_s2_lq;
  output wire [P-1:0] agu_s2_epoch;
  output wire [P-1:0] agu_s2_half;
  output wire [P*WORD_W-1:0] agu_s2_word;
  output wire [P*LK_WORD_BYTES-1:0] agu_s2_mask;
  output wire [P*LK_VA_W-1:0] agu_s2_va;
  output wire [P*LK_SIZE_W-1:0] agu_s2_size;
  output wire [P-1:0] agu_s2_signed;
  output wire [P-1:0] agu_s2_split;
  output wire [P-1:0] agu_s4_valid;
  output wire [P*IW-1:0] agu_s4_lq;
  output wire [P-1:0] agu_s4_epoch;
  output wire [P-1:0] agu_s4_half;
  output wire [P-1:0] agu_s4_exec;
  output wire [P-1:0] agu_s4_fwd_sq;
  output wire [P*LK_ROB_W-1:0] agu_s4_fwd_rob;
  output wire [P-1:0] agu_s4_fwd_sb;
  output wire [SNAP_LANES-1:0] agu_snap_valid;  // stage 3 lanes, then stage 4 lanes
  output wire [SNAP_LANES*IW-1:0] agu_snap_lq;
  output wire [SNAP_LANES-1:0] agu_snap_half;

  // STORE QUEUE
  input wire [SQ_ENTRIES*LK_KIND_W-1:0] sq_fwd_kind;
  input wire [SQ_ENTRIES*LK_ROB_W-1:0] sq_fwd_rob;
  output wire sta_s1_valid;
  output wire [JW-1:0] sta_s1_sq;
  output wire [LK_VA_W-1:0] sta_s1_va;
  output wire [LK_SIZE_W-1:0] sta_s1_size;
  output wire sta_s2_valid;
  output wire [JW-1:0] sta_s2_sq;
  output wire sta_s2_half;
  output wire sta_s2_miss;
  output wire sta_s2_fault;
  output wire [LK_PPN_W-1:0] sta_s2_frame;
  input wire sq_rei_valid;
  input wire [LK_TID_W-1:0] sq_rei_thread;
  input wire [JW-1:0] sq_rei_sq;
  input wire [LK_VA_W-1:0] sq_rei_va;
  input wire [LK_SIZE_W-1:0] sq_rei_size;
  output wire sq_rei_ready;
  input wire [T-1:0] sq_std_ready;
  output wire agu_std_valid;

  // DATA TLB
  output wire [PORTS-1:0] tlb_lookup_valid_s2;
  output wire [PORTS*LK_TID_W-1:0] tlb_lookup_thread_s2;
  output wire [PORTS*LK_XLEN-1:0] tlb_lookup_va_s2;
  output wire [PORTS-1:0] tlb_lookup_read_s2;
  output wire [PORTS-1:0] tlb_lookup_write_s2;
  input wire [PORTS*LK_PA_W-1:0] tlb_pa_s2;
  input wire [PORTS-1:0] tlb_hit_s2;
  input wire [PORTS-1:0] tlb_miss_s2;
  input wire [PORTS-1:0] tlb_fault_s2;
  input wire [PORTS*LK_CAUSE_W-1:0] tlb_cause_s2;

  // FORWARDING NETWORK
  output wire [P-1:0] fwd_ld_valid_s2;
  output wire [P*LK_TID_W-1:0] fwd_ld_thread_s2;
  output wire [P*LK_ROB_W-1:0] fwd_ld_rob_s2;
  output wire [P*INDEX_W-1:0] fwd_ld_word_s2;
  output wire [P*LK_WORD_BYTES-1:0] fwd_ld_mask_s2;
  output wire [P*LK_PPN_W-1:0] fwd_ld_frame_s3;
  input wire [P-1:0] fwd_valid_s4;
  input wire [P*LK_OUTCOME_W-1:0] fwd_outcome_s4;
  input wire [P*LK_REASON_W-1:0] fwd_reason_s4;
  input wire [P*JW-1:0] fwd_sq_s4;
  input wire [P*LK_ROB_W-1:0] fwd_rob_s4;
  input wire [P-1:0] fwd_committed_s4;
  input wire [P*LK_XLEN-1:0] fwd_word_s4;

  // L1 LOAD PORT
  output wire [P-1:0] dc_ld_valid_s1;
  output wire [P*INDEX_W-1:0] dc_ld_index_s1;
  output wire [P-1:0] dc_ld_valid_s2;
  output wire [P*LK_TID_W-1:0] dc_ld_thread_s2;
  output wire [P*LK_PA_W-1:0] dc_ld_pa_s2;
  output wire [P-1:0] dc_ld_xlat_s2;
  input wire [P-1:0] dc_ld_hit_s3;
  input wire [P-1:0] dc_ld_replay_s4;
  input wire [P*LK_REASON_W-1:0] dc_ld_reason_s4;
  input wire [P*LK_MSHR_IDX_W-1:0] dc_ld_mshr_s4;
  input wire [P*LK_XLEN-1:0] dc_ld_word_s4;

  // DISAMBIGUATION
  output wire [P-1:0] agu_flt_valid_s3;
  output wire [P*LK_TID_W-1:0] agu_flt_thread_s3;
  output wire [P*IW-1:0] agu_flt_lq_s3;
  output wire [P-1:0] agu_flt_epoch_s3;
  output wire [P-1:0] agu_flt_half_s3;
  output wire [P*LK_LINE_W-1:0] agu_flt_line_s3;
  input wire [P-1:0] dis_probe_replay_s3;
  input wire [P*SLOT_W-1:0] dis_probe_slot_s3;
  output wire agu_sta_valid_s3;
  output wire [LK_TID_W-1:0] agu_sta_thread_s3;
  output wire [LK_ROB_W-1:0] agu_sta_rob_s3;
  output wire [JW-1:0] agu_sta_sq_s3;
  output wire agu_sta_half_s3;
  output wire [WORD_W-1:0] agu_sta_word_s3;
  output wire [LK_WORD_BYTES-1:0] agu_sta_mask_s3;

  // ISSUE ARBITRATION
  wire [P-1:0] s1_split_lower;
  wire [T-1:0] lq_rei_room;
  wire [T-1:0] lq_take;
  wire [P-1:0] core_free;
  wire [P-1:0] rei_next;
  wire [P*LK_TID_W-1:0] rei_next_thread;
  wire [P-1:0] own_upper;
  wire [P-1:0] own_rei;
  wire [P-1:0] rei_valid;
  wire [P*LK_TID_W-1:0] rei_thread;
  wire [P*LK_ROB_W-1:0] rei_rob;
  wire [P*IW-1:0] rei_lq;
  wire [P-1:0] rei_epoch;
  wire [P*LK_VA_W-1:0] rei_va;
  wire [P*LK_SIZE_W-1:0] rei_size;
  wire [P-1:0] rei_signed;
  wire [P-1:0] rei_split;

  lk_agu_issue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .s1_split_lower  (s1_split_lower),
      .kill_valid      (kill_valid),
      .kill_rob        (kill_rob),
      .rpl_rei_valid   (rpl_rei_valid),
      .rpl_rei_thread  (rpl_rei_thread),
      .rpl_rei_rob     (rpl_rei_rob),
      .rpl_rei_lq      (rpl_rei_lq),
      .rpl_rei_epoch   (rpl_rei_epoch),
      .rpl_rei_va      (rpl_rei_va),
      .rpl_rei_size    (rpl_rei_size),
      .rpl_rei_signed  (rpl_rei_signed),
      .rpl_rei_split   (rpl_rei_split),
      .agu_rei_ready   (agu_rei_ready),
      .lq_rei_valid    (lq_rei_valid),
      .lq_rei_thread   (lq_rei_thread),
      .lq_rei_lq       (lq_rei_lq),
      .lq_rei_epoch    (lq_rei_epoch),
      .lq_rei_rob      (lq_rei_rob),
      .lq_rei_va       (lq_rei_va),
      .lq_rei_size     (lq_rei_size),
      .lq_rei_signed   (lq_rei_signed),
      .lq_rei_split    (lq_rei_split),
      .agu_lq_rei_ready(agu_lq_rei_ready),
      .lq_rei_room     (lq_rei_room),
      .lq_take         (lq_take),
      .core_free       (core_free),
      .rei_next        (rei_next),
      .rei_next_thread (rei_next_thread),
      .own_upper_q     (own_upper),
      .own_rei_q       (own_rei),
      .rei_valid_q     (rei_valid),
      .rei_thread_q    (rei_thread),
      .rei_rob_q       (rei_rob),
      .rei_lq_q        (rei_lq),
      .rei_epoch_q     (rei_epoch),
      .rei_va_q        (rei_va),
      .rei_size_q      (rei_size),
      .rei_signed_q    (rei_signed),
      .rei_split_q     (rei_split)
  );

  // LOAD READIES
  wire [  P*T-1:0] s1_early;
  wire [P*T*2-1:0] s1_quota;
  wire [P*T*2-1:0] count_early;
  wire [P*T*2-1:0] count_quota;

  lk_agu_ready #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_ready (
      .clk            (clk),
      .rst_n          (rst_n),
      .rpl_credit     (rpl_credit),
      .dc_mshr_count  (dc_mshr_count),
      .thr_active     (thr_active),
      .s1_early       (s1_early),
      .s1_quota       (s1_quota),
      .count_early    (count_early),
      .count_quota    (count_quota),
      .ins_valid      (ins_valid_s4),
      .ins_thread     (ins_thread_s4),
      .lq_take        (lq_take),
      .core_free      (core_free),
      .rei_next       (rei_next),
      .rei_next_thread(rei_next_thread),
      .lq_rei_room    (lq_rei_room),
      .ld_ready       (ld_ready)
  );

  // LOAD PIPES
  genvar pipe;
  generate
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin : g_pipe
      wire valid_s4;
      wire [LK_TID_W-1:0] thread_s4;
      wire [LK_ROB_W-1:0] rob_s4;
      wire [IW-1:0] lq_s4;
      wire epoch_s4;
      wire [LK_XLEN-1:0] va_s4;
      wire [LK_WORD_OFF_W-1:0] addr_s4;
      wire [LK_SIZE_W-1:0] size_s4;
      wire signed_s4;
      wire split_s4;
      wire half_s4;
      wire hit_s4;
      wire miss_s4;
      wire fault_s4;
      wire [LK_CAUSE_W-1:0] cause_s4;
      wire probe_s4;
      wire [SLOT_W-1:0] probe_slot_s4;

      lk_agu_ld_pipe #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_ld_pipe (
          .clk                 (clk),
          .rst_n               (rst_n),
          .own_upper           (own_upper[pipe]),
          .own_rei             (own_rei[pipe]),
          .rei_valid           (rei_valid[pipe]),
          .rei_thread          (rei_thread[pipe*LK_TID_W+:LK_TID_W]),
          .rei_rob             (rei_rob[pipe*LK_ROB_W+:LK_ROB_W]),
          .rei_lq              (rei_lq[pipe*IW+:IW]),
          .rei_epoch           (rei_epoch[pipe]),
          .rei_va              (rei_va[pipe*LK_VA_W+:LK_VA_W]),
          .rei_size            (rei_size[pipe*LK_SIZE_W+:LK_SIZE_W]),
          .rei_signed          (rei_signed[pipe]),
          .rei_split           (rei_split[pipe]),
          .ld_valid            (ld_valid[pipe]),
          .ld_thread           (ld_thread[pipe*LK_TID_W+:LK_TID_W]),
          .ld_lq               (ld_lq[pipe*IW+:IW]),
          .ld_base             (ld_base[pipe*LK_XLEN+:LK_XLEN]),
          .ld_offset           (ld_offset[pipe*LK_OFFSET_W+:LK_OFFSET_W]),
          .ld_size             (ld_size[pipe*LK_SIZE_W+:LK_SIZE_W]),
          .ld_signed           (ld_signed[pipe]),
          .ld_ready            (ld_ready[pipe*T+:T]),
          .lq_epoch            (lq_epoch),
          .lq_rob              (lq_rob),
          .kill_valid          (kill_valid),
          .kill_rob            (kill_rob),
          .s1_split_lower      (s1_split_lower[pipe]),
          .s1_early            (s1_early[pipe*T+:T]),
          .s1_quota            (s1_quota[pipe*T*2+:T*2]),
          .count_early         (count_early[pipe*T*2+:T*2]),
          .count_quota         (count_quota[pipe*T*2+:T*2]),
          .dc_ld_valid_s1      (dc_ld_valid_s1[pipe]),
          .dc_ld_index_s1      (dc_ld_index_s1[pipe*INDEX_W+:INDEX_W]),
          .tlb_lookup_valid_s2 (tlb_lookup_valid_s2[pipe]),
          .tlb_lookup_thread_s2(tlb_lookup_thread_s2[pipe*LK_TID_W+:LK_TID_W]),
          .tlb_lookup_va_s2    (tlb_lookup_va_s2[pipe*LK_XLEN+:LK_XLEN]),
          .tlb_pa_s2           (tlb_pa_s2[pipe*LK_PA_W+:LK_PA_W]),
          .tlb_hit_s2          (tlb_hit_s2[pipe]),
          .tlb_miss_s2         (tlb_miss_s2[pipe]),
          .tlb_fault_s2        (tlb_fault_s2[pipe]),
          .tlb_cause_s2        (tlb_cause_s2[pipe*LK_CAUSE_W+:LK_CAUSE_W]),
          .fwd_ld_valid_s2     (fwd_ld_valid_s2[pipe]),
          .fwd_ld_thread_s2    (fwd_ld_thread_s2[pipe*LK_TID_W+:LK_TID_W]),
          .fwd_ld_rob_s2       (fwd_ld_rob_s2[pipe*LK_ROB_W+:LK_ROB_W]),
          .fwd_ld_word_s2      (fwd_ld_word_s2[pipe*INDEX_W+:INDEX_W]),
          .fwd_ld_mask_s2      (fwd_ld_mask_s2[pipe*LK_WORD_BYTES+:LK_WORD_BYTES]),
          .fwd_ld_frame_s3     (fwd_ld_frame_s3[pipe*LK_PPN_W+:LK_PPN_W]),
          .dc_ld_valid_s2      (dc_ld_valid_s2[pipe]),
          .dc_ld_thread_s2     (dc_ld_thread_s2[pipe*LK_TID_W+:LK_TID_W]),
          .dc_ld_pa_s2         (dc_ld_pa_s2[pipe*LK_PA_W+:LK_PA_W]),
          .dc_ld_xlat_s2       (dc_ld_xlat_s2[pipe]),
          .dc_ld_hit_s3        (dc_ld_hit_s3[pipe]),
          .agu_s2_valid        (agu_s2_valid[pipe]),
          .agu_s2_lq           (agu_s2_lq[pipe*IW+:IW]),
          .agu_s2_epoch        (agu_s2_epoch[pipe]),
          .agu_s2_half         (agu_s2_half[pipe]),
          .agu_s2_word         (agu_s2_word[pipe*WORD_W+:WORD_W]),
          .agu_s2_mask         (agu_s2_mask[pipe*LK_WORD_BYTES+:LK_WORD_BYTES]),
          .agu_s2_va           (agu_s2_va[pipe*LK_VA_W+:LK_VA_W]),
          .agu_s2_size         (agu_s2_size[pipe*LK_SIZE_W+:LK_SIZE_W]),
          .agu_s2_signed       (agu_s2_signed[pipe]),
          .agu_s2_split        (agu_s2_split[pipe]),
          .agu_flt_valid_s3    (agu_flt_valid_s3[pipe]),
          .agu_flt_thread_s3   (agu_flt_thread_s3[pipe*LK_TID_W+:LK_TID_W]),
          .agu_flt_lq_s3       (agu_flt_lq_s3[pipe*IW+:IW]),
          .agu_flt_epoch_s3    (agu_flt_epoch_s3[pipe]),
          .agu_flt_half_s3     (agu_flt_half_s3[pipe]),
          .agu_flt_line_s3     (agu_flt_line_s3[pipe*LK_LINE_W+:LK_LINE_W]),
          .dis_probe_replay_s3 (dis_probe_replay_s3[pipe]),
          .dis_probe_slot_s3   (dis_probe_slot_s3[pipe*SLOT_W+:SLOT_W]),
          .valid_s4            (valid_s4),
          .thread_s4           (thread_s4),
          .rob_s4              (rob_s4),
          .lq_s4               (lq_s4),
          .epoch_s4            (epoch_s4),
          .va_s4               (va_s4),
          .addr_s4             (addr_s4),
          .size_s4             (size_s4),
          .signed_s4           (signed_s4),
          .split_s4            (split_s4),
          .half_s4             (half_s4),
          .hit_s4              (hit_s4),
          .miss_s4             (miss_s4),
          .fault_s4            (fault_s4),
          .cause_s4            (cause_s4),
          .probe_s4            (probe_s4),
          .probe_slot_s4       (probe_slot_s4)
      );

      // A forward from a committed SQ store is written into the LQ as one from the
      // store buffer, because the core may already have reused that store's ROB id.
      wire half_fwd_sq;
      wire half_fwd_sb;

      assign agu_s4_fwd_sq[pipe] = half_fwd_sq && !fwd_committed_s4[pipe];
      assign agu_s4_fwd_sb[pipe] = half_fwd_sb || (half_fwd_sq && fwd_committed_s4[pipe]);

      lk_agu_wb #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_wb (
          .clk            (clk),
          .valid_s4       (valid_s4),
          .thread_s4      (thread_s4),
          .rob_s4         (rob_s4),
          .lq_s4          (lq_s4),
          .epoch_s4       (epoch_s4),
          .va_s4          (va_s4),
          .addr_s4        (addr_s4),
          .size_s4        (size_s4),
          .signed_s4      (signed_s4),
          .split_s4       (split_s4),
          .half_s4        (half_s4),
          .miss_s4        (miss_s4),
          .fault_s4       (fault_s4),
          .cause_s4       (cause_s4),
          .probe_s4       (probe_s4),
          .probe_slot_s4  (probe_slot_s4),
          .fwd_valid_s4   (fwd_valid_s4[pipe]),
          .fwd_outcome_s4 (fwd_outcome_s4[pipe*LK_OUTCOME_W+:LK_OUTCOME_W]),
          .fwd_reason_s4  (fwd_reason_s4[pipe*LK_REASON_W+:LK_REASON_W]),
          .fwd_sq_s4      (fwd_sq_s4[pipe*JW+:JW]),
          .fwd_rob_s4     (fwd_rob_s4[pipe*LK_ROB_W+:LK_ROB_W]),
          .fwd_word_s4    (fwd_word_s4[pipe*LK_XLEN+:LK_XLEN]),
          .dc_ld_replay_s4(dc_ld_replay_s4[pipe]),
          .dc_ld_reason_s4(dc_ld_reason_s4[pipe*LK_REASON_W+:LK_REASON_W]),
          .dc_ld_mshr_s4  (dc_ld_mshr_s4[pipe*LK_MSHR_IDX_W+:LK_MSHR_IDX_W]),
          .dc_ld_word_s4  (dc_ld_word_s4[pipe*LK_XLEN+:LK_XLEN]),
          .wb_valid       (wb_valid[pipe]),
          .wb_thread      (wb_thread[pipe*LK_TID_W+:LK_TID_W]),
          .wb_lq          (wb_lq[pipe*IW+:IW]),
          .wb_rob         (wb_rob[pipe*LK_ROB_W+:LK_ROB_W]),
          .wb_data        (wb_data[pipe*LK_XLEN+:LK_XLEN]),
          .wb_outcome     (wb_outcome[pipe*LK_OUTCOME_W+:LK_OUTCOME_W]),
          .wb_fwd_sq      (wb_fwd_sq[pipe*JW+:JW]),
          .wb_reason      (wb_reason[pipe*LK_REASON_W+:LK_REASON_W]),
          .wb_cause       (wb_cause[pipe*LK_CAUSE_W+:LK_CAUSE_W]),
          .wb_tval        (wb_tval[pipe*LK_XLEN+:LK_XLEN]),
          .agu_s4_valid   (agu_s4_valid[pipe]),
          .agu_s4_lq      (agu_s4_lq[pipe*IW+:IW]),
          .agu_s4_epoch   (agu_s4_epoch[pipe]),
          .agu_s4_half    (agu_s4_half[pipe]),
          .agu_s4_exec    (agu_s4_exec[pipe]),
          .agu_s4_fwd_sq  (half_fwd_sq),
          .agu_s4_fwd_rob (agu_s4_fwd_rob[pipe*LK_ROB_W+:LK_ROB_W]),
          .agu_s4_fwd_sb  (half_fwd_sb),
          .ins_valid_s4   (ins_valid_s4[pipe]),
          .ins_thread_s4  (ins_thread_s4[pipe*LK_TID_W+:LK_TID_W]),
          .ins_rob_s4     (ins_rob_s4[pipe*LK_ROB_W+:LK_ROB_W]),
          .ins_lq_s4      (ins_lq_s4[pipe*IW+:IW]),
          .ins_epoch_s4   (ins_epoch_s4[pipe]),
          .ins_reason_s4  (ins_reason_s4[pipe*LK_REASON_W+:LK_REASON_W]),
          .ins_event_s4   (ins_event_s4[pipe*LK_ROB_W+:LK_ROB_W]),
          .ins_va_s4      (ins_va_s4[pipe*LK_VA_W+:LK_VA_W]),
          .ins_size_s4    (ins_size_s4[pipe*LK_SIZE_W+:LK_SIZE_W]),
          .ins_signed_s4  (ins_signed_s4[pipe]),
          .ins_split_s4   (ins_split_s4[pipe])
      );

      // SNAPSHOT LANES
      assign agu_snap_valid[pipe] = agu_flt_valid_s3[pipe];
      assign agu_snap_lq[pipe*IW+:IW] = agu_flt_lq_s3[pipe*IW+:IW];
      assign agu_snap_half[pipe] = agu_flt_half_s3[pipe];
      assign agu_snap_valid[P+pipe] = valid_s4 && hit_s4;
      assign agu_snap_lq[(P+pipe)*IW+:IW] = lq_s4;
      assign agu_snap_half[P+pipe] = half_s4;

      // Load pipes only read
      assign tlb_lookup_read_s2[pipe] = 1'b1;
      assign tlb_lookup_write_s2[pipe] = 1'b0;
    end
  endgenerate

  // STORE-ADDRESS PIPE
  lk_agu_sta #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sta (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sta_valid           (sta_valid),
      .sta_thread          (sta_thread),
      .sta_sq              (sta_sq),
      .sta_base            (sta_base),
      .sta_offset          (sta_offset),
      .sta_size            (sta_size),
      .sta_ready           (sta_ready),
      .sq_rei_valid        (sq_rei_valid),
      .sq_rei_thread       (sq_rei_thread),
      .sq_rei_sq           (sq_rei_sq),
      .sq_rei_va           (sq_rei_va),
      .sq_rei_size         (sq_rei_size),
      .sq_rei_ready        (sq_rei_ready),
      .sq_fwd_kind         (sq_fwd_kind),
      .sq_fwd_rob          (sq_fwd_rob),
      .kill_valid          (kill_valid),
      .kill_rob            (kill_rob),
      .sta_s1_valid        (sta_s1_valid),
      .sta_s1_sq           (sta_s1_sq),
      .sta_s1_va           (sta_s1_va),
      .sta_s1_size         (sta_s1_size),
      .tlb_lookup_valid_s2 (tlb_lookup_valid_s2[STA_PORT]),
      .tlb_lookup_thread_s2(tlb_lookup_thread_s2[STA_PORT*LK_TID_W+:LK_TID_W]),
      .tlb_lookup_va_s2    (tlb_lookup_va_s2[STA_PORT*LK_XLEN+:LK_XLEN]),
      .tlb_lookup_read_s2  (tlb_lookup_read_s2[STA_PORT]),
      .tlb_lookup_write_s2 (tlb_lookup_write_s2[STA_PORT]),
      .tlb_pa_s2           (tlb_pa_s2[STA_PORT*LK_PA_W+:LK_PA_W]),
      .tlb_hit_s2          (tlb_hit_s2[STA_PORT]),
      .tlb_miss_s2         (tlb_miss_s2[STA_PORT]),
      .tlb_fault_s2        (tlb_fault_s2[STA_PORT]),
      .tlb_cause_s2        (tlb_cause_s2[STA_PORT*LK_CAUSE_W+:LK_CAUSE_W]),
      .sta_s2_valid        (sta_s2_valid),
      .sta_s2_sq           (sta_s2_sq),
      .sta_s2_half         (sta_s2_half),
      .sta_s2_miss         (sta_s2_miss),
      .sta_s2_fault        (sta_s2_fault),
      .sta_s2_frame        (sta_s2_frame),
      .agu_sta_valid_s3    (agu_sta_valid_s3),
      .agu_sta_thread_s3   (agu_sta_thread_s3),
      .agu_sta_rob_s3      (agu_sta_rob_s3),
      .agu_sta_sq_s3       (agu_sta_sq_s3),
      .agu_sta_half_s3     (agu_sta_half_s3),
      .agu_sta_word_s3     (agu_sta_word_s3),
      .agu_sta_mask_s3     (agu_sta_mask_s3),
      .stc_valid           (stc_valid),
      .stc_thread          (stc_thread),
      .stc_sq              (stc_sq),
      .stc_rob             (stc_rob),
      .stc_except          (stc_except),
      .stc_cause           (stc_cause),
      .stc_tval            (stc_tval)
  );

  // STORE-DATA PIPE
  lk_agu_std #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_std (
      .std_valid    (std_valid),
      .std_thread   (std_thread),
      .std_ready    (std_ready),
      .sq_std_ready (sq_std_ready),
      .agu_std_valid(agu_std_valid)
  );

endmodule

// Replay queue and flush controller.
module lk_rpl #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    thr_active,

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

    rpl_park_valid,
    rpl_park_lq,
    rpl_park_epoch,
    rpl_park_reason,
    rpl_park_event,

    tlb_walk_done,
    dc_mshr_free,
    dc_mshr_count,
    sq_wake_std_valid,
    sq_wake_std_thread,
    sq_wake_std_rob,
    sq_wake_drain_valid,
    sq_wake_drain_thread,
    sq_wake_drain_rob,
    dis_probe_done,
    lq_epoch,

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

    flush_valid,
    flush_thread,
    flush_rob,
    dis_viol_valid,
    dis_viol_thread,
    dis_viol_rob,
    dis_viol_pc,

    kill_valid,
    kill_rob,
    viol_valid,
    viol_thread,
    viol_rob,
    viol_pc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LK_RPL_ENTRIES;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam IW = LK_LQ_IDX_W;
  localparam RW = LK_ROB_W;
  localparam CW = LK_RPL_IDX_W + 1;

  input wire clk;
  input wire rst_n;

  input wire [T-1:0] thr_active;

  // INSERT FROM STAGE 4
  input wire [P-1:0] ins_valid_s4;
  input wire [P*LK_TID_W-1:0] ins_thread_s4;
  input wire [P*RW-1:0] ins_rob_s4;
  input wire [P*IW-1:0] ins_lq_s4;
  input wire [P-1:0] ins_epoch_s4;
  input wire [P*LK_REASON_W-1:0] ins_reason_s4;
  input wire [P*RW-1:0] ins_event_s4;
  input wire [P*LK_VA_W-1:0] ins_va_s4;
  input wire [P*LK_SIZE_W-1:0] ins_size_s4;
  input wire [P-1:0] ins_signed_s4;
  input wire [P-1:0] ins_split_s4;

  output wire [P-1:0] rpl_park_valid;
  output wire [P*IW-1:0] rpl_park_lq;
  output wire [P-1:0] rpl_park_epoch;
  output wire [P*LK_REASON_W-1:0] rpl_park_reason;
  output wire [P*RW-1:0] rpl_park_event;

  // WAKE EVENTS
  input wire [T-1:0] tlb_walk_done;
  input wire [T-1:0] dc_mshr_free;
  input wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input wire sq_wake_std_valid;
  input wire [LK_TID_W-1:0] sq_wake_std_thread;
  input wire [RW-1:0] sq_wake_std_rob;
  input wire sq_wake_drain_valid;
  input wire [LK_TID_W-1:0] sq_wake_drain_thread;
  input wire [RW-1:0] sq_wake_drain_rob;
  input wire [LK_PROBE_QUEUE-1:0] dis_probe_done;
  input wire [LQ_ENTRIES-1:0] lq_epoch;

  // RE-ISSUE AND CREDITS
  output wire [P-1:0] rpl_rei_valid;
  output wire [P*LK_TID_W-1:0] rpl_rei_thread;
  output wire [P*RW-1:0] rpl_rei_rob;
  output wire [P*IW-1:0] rpl_rei_lq;
  output wire [P-1:0] rpl_rei_epoch;
  output wire [P*LK_VA_W-1:0] rpl_rei_va;
  output wire [P*LK_SIZE_W-1:0] rpl_rei_size;
  output wire [P-1:0] rpl_rei_signed;
  output wire [P-1:0] rpl_rei_split;
  input wire [P-1:0] agu_rei_ready;

  output wire [T*CW-1:0] rpl_credit;

  // FLUSH AND VIOLATION
  input wire flush_valid;
  input wire [LK_TID_W-1:0] flush_thread;
  input wire [RW-1:0] flush_rob;
  input wire dis_viol_valid;
  input wire [LK_TID_W-1:0] dis_viol_thread;
  input wire [RW-1:0] dis_viol_rob;
  input wire [LK_PC_W-1:0] dis_viol_pc;

  output wire [T-1:0] kill_valid;
  output wire [T*RW-1:0] kill_rob;
  output wire viol_valid;
  output wire [LK_TID_W-1:0] viol_thread;
  output wire [RW-1:0] viol_rob;
  output wire [LK_PC_W-1:0] viol_pc;

  // FLUSH CONTROLLER
  wire [T-1:0] core_kill;
  wire [T-1:0] viol_kill;

  lk_rpl_flush u_flush (
      .flush_valid    (flush_valid),
      .flush_thread   (flush_thread),
      .flush_rob      (flush_rob),
      .dis_viol_valid (dis_viol_valid),
      .dis_viol_thread(dis_viol_thread),
      .dis_viol_rob   (dis_viol_rob),
      .dis_viol_pc    (dis_viol_pc),
      .kill_valid     (kill_valid),
      .kill_rob       (kill_rob),
      .core_kill      (core_kill),
      .viol_kill      (viol_kill),
      .viol_valid     (viol_valid),
      .viol_thread    (viol_thread),
      .viol_rob       (viol_rob),
      .viol_pc        (viol_pc)
  );

  // ENTRIES
  wire [N-1:0] load_mask;
  wire [N-1:0] take_mask;
  // Wake state, lost inserts and register sources are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] entry_woken;
  wire [N*LK_REASON_W-1:0] entry_reason;
  wire [P-1:0] ins_lost;
  wire [P*LK_RPL_IDX_W-1:0] rei_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] entry_valid;
  wire [N-1:0] entry_ready;
  wire [N-1:0] entry_drop;
  wire [N-1:0] entry_stale;
  wire [N*LK_TID_W-1:0] entry_thread;
  wire [N*RW-1:0] entry_rob;
  wire [N*IW-1:0] entry_lq;
  wire [N-1:0] entry_epoch;
  wire [N*LK_VA_W-1:0] entry_va;
  wire [N*LK_SIZE_W-1:0] entry_size;
  wire [N-1:0] entry_signed;
  wire [N-1:0] entry_split;
  wire [N*N-1:0] older;
  wire [P-1:0] ins_claim;
  wire [T-1:0] over_cap;

  lk_rpl_entries #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ins_valid_s4        (ins_valid_s4),
      .ins_thread_s4       (ins_thread_s4),
      .ins_rob_s4          (ins_rob_s4),
      .ins_lq_s4           (ins_lq_s4),
      .ins_epoch_s4        (ins_epoch_s4),
      .ins_reason_s4       (ins_reason_s4),
      .ins_event_s4        (ins_event_s4),
      .ins_va_s4           (ins_va_s4),
      .ins_size_s4         (ins_size_s4),
      .ins_signed_s4       (ins_signed_s4),
      .ins_split_s4        (ins_split_s4),
      .rpl_park_valid      (rpl_park_valid),
      .rpl_park_lq         (rpl_park_lq),
      .rpl_park_epoch      (rpl_park_epoch),
      .rpl_park_reason     (rpl_park_reason),
      .rpl_park_event      (rpl_park_event),
      .tlb_walk_done       (tlb_walk_done),
      .dc_mshr_free        (dc_mshr_free),
      .dc_mshr_count       (dc_mshr_count),
      .sq_wake_std_valid   (sq_wake_std_valid),
      .sq_wake_std_thread  (sq_wake_std_thread),
      .sq_wake_std_rob     (sq_wake_std_rob),
      .sq_wake_drain_valid (sq_wake_drain_valid),
      .sq_wake_drain_thread(sq_wake_drain_thread),
      .sq_wake_drain_rob   (sq_wake_drain_rob),
      .dis_probe_done      (dis_probe_done),
      .lq_epoch            (lq_epoch),
      .kill_valid          (kill_valid),
      .kill_rob            (kill_rob),
      .core_kill           (core_kill),
      .flush_rob           (flush_rob),
      .viol_kill           (viol_kill),
      .viol_rob            (dis_viol_rob),
      .over_cap            (over_cap),
      .load_mask           (load_mask),
      .take_mask           (take_mask),
      .entry_valid         (entry_valid),
      .entry_woken         (entry_woken),
      .entry_ready         (entry_ready),
      .entry_drop          (entry_drop),
      .entry_stale         (entry_stale),
      .entry_thread        (entry_thread),
      .entry_rob           (entry_rob),
      .entry_lq            (entry_lq),
      .entry_epoch         (entry_epoch),
      .entry_reason        (entry_reason),
      .entry_va            (entry_va),
      .entry_size          (entry_size),
      .entry_signed        (entry_signed),
      .entry_split         (entry_split),
      .older               (older),
      .ins_claim           (ins_claim),
      .ins_lost            (ins_lost)
  );

  // RE-ISSUE
  lk_rpl_issue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry_ready   (entry_ready),
      .entry_drop    (entry_drop),
      .entry_stale   (entry_stale),
      .entry_thread  (entry_thread),
      .entry_rob     (entry_rob),
      .entry_lq      (entry_lq),
      .entry_epoch   (entry_epoch),
      .entry_va      (entry_va),
      .entry_size    (entry_size),
      .entry_signed  (entry_signed),
      .entry_split   (entry_split),
      .older         (older),
      .load_mask     (load_mask),
      .take_mask     (take_mask),
      .rpl_rei_valid (rpl_rei_valid),
      .rpl_rei_thread(rpl_rei_thread),
      .rpl_rei_rob   (rpl_rei_rob),
      .rpl_rei_lq    (rpl_rei_lq),
      .rpl_rei_epoch (rpl_rei_epoch),
      .rpl_rei_va    (rpl_rei_va),
      .rpl_rei_size  (rpl_rei_size),
      .rpl_rei_signed(rpl_rei_signed),
      .rpl_rei_split (rpl_rei_split),
      .agu_rei_ready (agu_rei_ready),
      .rei_entry     (rei_entry)
  );

  // CREDITS
  lk_rpl_credit u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .thr_active  (thr_active),
      .rei_take    (rpl_rei_valid & agu_rei_ready),
      .rei_thread  (rpl_rei_thread),
      .rei_split   (rpl_rei_split),
      .entry_valid (entry_valid),
      .entry_thread(entry_thread),
      .ins_claim   (ins_claim),
      .ins_thread  (ins_thread_s4),
      .rpl_credit  (rpl_credit),
      .over_cap    (over_cap)
  );

endmodule

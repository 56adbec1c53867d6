// Load queue with age matrix, per-thread order rings and two CAM ports.
module lk_lq #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_thread,
    alloc_kind,
    alloc_aq,
    alloc_rob,
    alloc_pc,
    alloc_lq_we,
    alloc_lq,
    alloc_lq_pick,
    alloc_lq_take,
    alloc_sq_we,
    fence_busy,

    ord_valid,
    ord_thread,
    ord_rob,

    s2_valid,
    s2_lq,
    s2_epoch,
    s2_half,
    s2_word,
    s2_mask,
    s2_va,
    s2_size,
    s2_signed,
    s2_split,

    s3_flt_valid,
    s3_flt_lq,
    s3_flt_epoch,
    s3_flt_half,
    s3_flt_idx,

    s4_valid,
    s4_lq,
    s4_epoch,
    s4_half,
    s4_exec,
    s4_fwd_sq,
    s4_fwd_rob,
    s4_fwd_sb,

    park_valid,
    park_lq,
    park_epoch,
    park_reason,
    park_event,

    wake_std_valid,
    wake_std_thread,
    wake_std_rob,
    wake_drain_valid,
    wake_drain_thread,
    wake_drain_rob,
    wake_fill_valid,
    wake_fill_mshr,

    rei_valid,
    rei_ready,
    rei_thread,
    rei_lq,
    rei_epoch,
    rei_rob,
    rei_va,
    rei_size,
    rei_signed,
    rei_split,

    cmt_valid,
    cmt_thread,
    cmt_rob,
    cmt_kind,

    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,

    flt_walk_ready,
    rm_thread,
    rm_flt_valid,
    rm_flt_idx,
    lq_free,
    lq_epoch,
    lq_rob,
    lq_flt_ins,

    scam_valid,
    scam_thread,
    scam_rob,
    scam_word,
    scam_mask,
    scam_hit,
    scam_ld_rob,
    scam_ld_pc,

    lsnap_valid,
    lsnap_thread,
    lsnap_pipe_valid,
    lsnap_pipe_lq,
    lsnap_pipe_half,
    lcam_valid,
    lcam_hot,
    lcam_line,
    lcam_hit,
    lcam_ld_rob,
    lcam_ld_pc
);

  // Shared include files declare more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam SLOT_W = $clog2(LK_LQ_CAP + 1);
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam EVENT_W = LK_ROB_W;
  localparam L = LK_ALLOC_LANES;
  localparam P = LK_LD_PIPES;
  localparam RM_LANES = LK_CMT_LOADS_MAX + 2;
  localparam PIPE_LOADS = 2 * LK_LD_PIPES;

  input wire clk;
  input wire rst_n;

  // ALLOCATION
  input wire [L*LK_TID_W-1:0] alloc_thread;
  input wire [L*LK_KIND_W-1:0] alloc_kind;
  input wire [L-1:0] alloc_aq;
  input wire [L*LK_ROB_W-1:0] alloc_rob;
  input wire [L*LK_PC_W-1:0] alloc_pc;
  input wire [L-1:0] alloc_lq_we;
  input wire [L*IW-1:0] alloc_lq;
  input wire [LK_ALLOC_LOADS_MAX*N-1:0] alloc_lq_pick;
  input wire [LK_ALLOC_LOADS_MAX-1:0] alloc_lq_take;
  input wire [L-1:0] alloc_sq_we;
  // Read only by the bound checker, which holds it against the ordering lists.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_THREADS-1:0] fence_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // ORDERED COMPLETION
  input wire ord_valid;
  input wire [LK_TID_W-1:0] ord_thread;
  input wire [LK_ROB_W-1:0] ord_rob;

  // LOAD PIPE WRITES
  input wire [P-1:0] s2_valid;
  input wire [P*IW-1:0] s2_lq;
  input wire [P-1:0] s2_epoch;
  input wire [P-1:0] s2_half;
  input wire [P*WORD_W-1:0] s2_word;
  input wire [P*LK_WORD_BYTES-1:0] s2_mask;
  input wire [P*LK_VA_W-1:0] s2_va;
  input wire [P*LK_SIZE_W-1:0] s2_size;
  input wire [P-1:0] s2_signed;
  input wire [P-1:0] s2_split;

  input wire [P-1:0] s3_flt_valid;
  input wire [P*IW-1:0] s3_flt_lq;
  input wire [P-1:0] s3_flt_epoch;
  input wire [P-1:0] s3_flt_half;
  input wire [P*HALF_IDX_W-1:0] s3_flt_idx;

  input wire [P-1:0] s4_valid;
  input wire [P*IW-1:0] s4_lq;
  input wire [P-1:0] s4_epoch;
  input wire [P-1:0] s4_half;
  input wire [P-1:0] s4_exec;
  input wire [P-1:0] s4_fwd_sq;
  input wire [P*LK_ROB_W-1:0] s4_fwd_rob;
  input wire [P-1:0] s4_fwd_sb;

  // PARKING AND RE-ISSUE
  input wire [P-1:0] park_valid;
  input wire [P*IW-1:0] park_lq;
  input wire [P-1:0] park_epoch;
  input wire [P*LK_REASON_W-1:0] park_reason;
  input wire [P*EVENT_W-1:0] park_event;

  input wire wake_std_valid;
  input wire [LK_TID_W-1:0] wake_std_thread;
  input wire [LK_ROB_W-1:0] wake_std_rob;
  input wire wake_drain_valid;
  input wire [LK_TID_W-1:0] wake_drain_thread;
  input wire [LK_ROB_W-1:0] wake_drain_rob;
  input wire wake_fill_valid;
  input wire [LK_MSHR_IDX_W-1:0] wake_fill_mshr;

  output wire rei_valid;
  input wire rei_ready;
  output wire [LK_TID_W-1:0] rei_thread;
  output wire [IW-1:0] rei_lq;
  output wire rei_epoch;
  output wire [LK_ROB_W-1:0] rei_rob;
  output wire [LK_VA_W-1:0] rei_va;
  output wire [LK_SIZE_W-1:0] rei_size;
  output wire rei_signed;
  output wire rei_split;

  // COMMIT AND FLUSH
  input wire [LK_CMT_LANES-1:0] cmt_valid;
  input wire [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  // The commit ROB ids are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_CMT_LANES*LK_ROB_W-1:0] cmt_rob;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;

  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;

  // FILTER REMOVAL AND FREES
  input wire flt_walk_ready;
  output wire [RM_LANES-1:0] rm_thread;
  output wire [RM_LANES*2-1:0] rm_flt_valid;
  output wire [RM_LANES*2*HALF_IDX_W-1:0] rm_flt_idx;
  output wire [N-1:0] lq_free;
  output wire [N-1:0] lq_epoch;
  output wire [N*LK_ROB_W-1:0] lq_rob;
  output wire [2*N-1:0] lq_flt_ins;

  // STORE CAM
  input wire scam_valid;
  input wire [LK_TID_W-1:0] scam_thread;
  input wire [LK_ROB_W-1:0] scam_rob;
  input wire [2*WORD_W-1:0] scam_word;
  input wire [2*LK_WORD_BYTES-1:0] scam_mask;
  output wire scam_hit;
  output wire [LK_ROB_W-1:0] scam_ld_rob;
  output wire [LK_PC_W-1:0] scam_ld_pc;

  // LINE CAM
  input wire [LK_PROBE_QUEUE-1:0] lsnap_valid;  // capture into this slot
  input wire [LK_PROBE_QUEUE*LK_TID_W-1:0] lsnap_thread;
  input wire [PIPE_LOADS-1:0] lsnap_pipe_valid;
  input wire [PIPE_LOADS*IW-1:0] lsnap_pipe_lq;
  input wire [PIPE_LOADS-1:0] lsnap_pipe_half;
  input wire lcam_valid;
  input wire [LK_PROBE_QUEUE-1:0] lcam_hot;
  input wire [LK_LINE_W-1:0] lcam_line;
  output wire lcam_hit;
  output wire [LK_ROB_W-1:0] lcam_ld_rob;
  output wire [LK_PC_W-1:0] lcam_ld_pc;

  // ENTRY STATE
  wire [N-1:0] entry_live;
  wire [N-1:0] entry_removing;
  wire [N-1:0] entry_thread;
  wire [N-1:0] entry_epoch;
  wire [N-1:0] entry_ordered;
  wire [N-1:0] entry_split;
  // Park state and the SB forwarding flag are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] entry_parked;
  wire [2*N-1:0] entry_fwd_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] entry_woken;
  wire [2*N-1:0] entry_exec;
  wire [2*N-1:0] entry_addressed;
  wire [2*N-1:0] entry_fwd_sq;
  wire [2*N-1:0] entry_flt_ins;
  wire [N*LK_ROB_W-1:0] entry_rob;
  wire [N*LK_PC_W-1:0] entry_pc;
  wire [N*SLOT_W-1:0] entry_slot;
  wire [N*LK_VA_W-1:0] entry_va;
  wire [N*LK_SIZE_W-1:0] entry_size;
  wire [N-1:0] entry_signed;
  wire [2*N*WORD_W-1:0] entry_word;
  wire [2*N*LK_WORD_BYTES-1:0] entry_mask;
  wire [2*N*LK_ROB_W-1:0] entry_fwd_rob;
  wire [2*N*HALF_IDX_W-1:0] entry_flt_idx;
  wire [N*N-1:0] older;

  wire [N-1:0] kill_mask;
  wire [N-1:0] pop_mask;
  wire [N-1:0] walk_mask;
  wire [N-1:0] take_mask;
  wire [L-1:0] alloc_kill;
  wire [LK_THREADS*L-1:0] lane_kill;

  // RINGS
  wire [L*SLOT_W-1:0] push_slot0;
  wire [L*SLOT_W-1:0] push_slot1;
  wire [1:0] pop_count0;
  wire [1:0] pop_count1;
  wire [LK_THREADS-1:0] rollback_valid;
  wire [LK_THREADS*SLOT_W-1:0] rollback_slots;
  wire [SLOT_W-1:0] ring_head0;
  wire [SLOT_W-1:0] ring_head1;
  // The head entries, tails and counts of the rings are read only by the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LK_CMT_LOADS_MAX*IW-1:0] head_entry0;
  wire [LK_CMT_LOADS_MAX*IW-1:0] head_entry1;
  wire [SLOT_W-1:0] ring_tail0;
  wire [SLOT_W-1:0] ring_count0;
  wire [SLOT_W-1:0] ring_tail1;
  wire [SLOT_W-1:0] ring_count1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [L-1:0] push0;
  reg [L-1:0] push1;
  reg [L*SLOT_W-1:0] alloc_slot;
  reg [N-1:0] alloc_hot;
  integer lane;

  always @(*) begin
    alloc_hot = {N{1'b0}};
    for (lane = 0; lane < L; lane = lane + 1) begin
      push0[lane] = alloc_lq_we[lane] && alloc_thread[lane*LK_TID_W+:LK_TID_W] == 1'b0;
      push1[lane] = alloc_lq_we[lane] && alloc_thread[lane*LK_TID_W+:LK_TID_W] == 1'b1;
      alloc_slot[lane*SLOT_W+:SLOT_W] = push1[lane] ? push_slot1[lane*SLOT_W+:SLOT_W] :
          push_slot0[lane*SLOT_W+:SLOT_W];
      if (alloc_lq_we[lane]) alloc_hot[alloc_lq[lane*IW+:IW]] = 1'b1;
    end
  end

  lk_lq_ring #(
      .SLOTS  (LK_LQ_CAP),
      .INDEX_W(IW),
      .LANES  (L),
      .POPS   (LK_CMT_LOADS_MAX)
  ) u_ring0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push0),
      .push_keep     (~lane_kill[0+:L]),
      .push_entry    (alloc_lq),
      .push_slot     (push_slot0),
      .pop_count     (pop_count0),
      .head_entry    (head_entry0),
      .rollback_valid(rollback_valid[0]),
      .rollback_slot (rollback_slots[0+:SLOT_W]),
      .head          (ring_head0),
      .tail          (ring_tail0),
      .count         (ring_count0)
  );

  lk_lq_ring #(
      .SLOTS  (LK_LQ_CAP),
      .INDEX_W(IW),
      .LANES  (L),
      .POPS   (LK_CMT_LOADS_MAX)
  ) u_ring1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push1),
      .push_keep     (~lane_kill[L+:L]),
      .push_entry    (alloc_lq),
      .push_slot     (push_slot1),
      .pop_count     (pop_count1),
      .head_entry    (head_entry1),
      .rollback_valid(rollback_valid[1]),
      .rollback_slot (rollback_slots[SLOT_W+:SLOT_W]),
      .head          (ring_head1),
      .tail          (ring_tail1),
      .count         (ring_count1)
  );

  // AGE MATRIX
  lk_lq_age #(
      .ENTRIES(N),
      .PICKS  (LK_ALLOC_LOADS_MAX)
  ) u_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc_pick(alloc_lq_pick),
      .alloc_take(alloc_lq_take),
      .older     (older)
  );

  // ENTRIES
  lk_lq_entries #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_entries (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_we         (alloc_lq_we),
      .alloc_index      (alloc_lq),
      .alloc_kill       (alloc_kill),
      .alloc_slot       (alloc_slot),
      .alloc_thread     (alloc_thread),
      .alloc_kind       (alloc_kind),
      .alloc_aq         (alloc_aq),
      .alloc_rob        (alloc_rob),
      .alloc_pc         (alloc_pc),
      .alloc_sq_we      (alloc_sq_we),
      .kill_valid       (kill_valid),
      .kill_rob         (kill_rob),
      .viol_kill        (viol_kill),
      .viol_rob         (viol_rob),
      .ord_valid        (ord_valid),
      .ord_thread       (ord_thread),
      .ord_rob          (ord_rob),
      .kill_mask        (kill_mask),
      .pop_mask         (pop_mask),
      .walk_mask        (walk_mask),
      .take_mask        (take_mask),
      .s2_valid         (s2_valid),
      .s2_lq            (s2_lq),
      .s2_epoch         (s2_epoch),
      .s2_half          (s2_half),
      .s2_word          (s2_word),
      .s2_mask          (s2_mask),
      .s2_va            (s2_va),
      .s2_size          (s2_size),
      .s2_signed        (s2_signed),
      .s2_split         (s2_split),
      .s3_flt_valid     (s3_flt_valid),
      .s3_flt_lq        (s3_flt_lq),
      .s3_flt_epoch     (s3_flt_epoch),
      .s3_flt_half      (s3_flt_half),
      .s3_flt_idx       (s3_flt_idx),
      .s4_valid         (s4_valid),
      .s4_lq            (s4_lq),
      .s4_epoch         (s4_epoch),
      .s4_half          (s4_half),
      .s4_exec          (s4_exec),
      .s4_fwd_sq        (s4_fwd_sq),
      .s4_fwd_rob       (s4_fwd_rob),
      .s4_fwd_sb        (s4_fwd_sb),
      .park_valid       (park_valid),
      .park_lq          (park_lq),
      .park_epoch       (park_epoch),
      .park_reason      (park_reason),
      .park_event       (park_event),
      .wake_std_valid   (wake_std_valid),
      .wake_std_thread  (wake_std_thread),
      .wake_std_rob     (wake_std_rob),
      .wake_drain_valid (wake_drain_valid),
      .wake_drain_thread(wake_drain_thread),
      .wake_drain_rob   (wake_drain_rob),
      .wake_fill_valid  (wake_fill_valid),
      .wake_fill_mshr   (wake_fill_mshr),
      .entry_live       (entry_live),
      .entry_removing   (entry_removing),
      .entry_thread     (entry_thread),
      .entry_epoch      (entry_epoch),
      .entry_ordered    (entry_ordered),
      .entry_split      (entry_split),
      .entry_parked     (entry_parked),
      .entry_woken      (entry_woken),
      .entry_exec       (entry_exec),
      .entry_addressed  (entry_addressed),
      .entry_fwd_sq     (entry_fwd_sq),
      .entry_fwd_sb     (entry_fwd_sb),
      .entry_flt_ins    (entry_flt_ins),
      .entry_rob        (entry_rob),
      .entry_pc         (entry_pc),
      .entry_slot       (entry_slot),
      .entry_va         (entry_va),
      .entry_size       (entry_size),
      .entry_signed     (entry_signed),
      .entry_word       (entry_word),
      .entry_mask       (entry_mask),
      .entry_fwd_rob    (entry_fwd_rob),
      .entry_flt_idx    (entry_flt_idx)
  );

  // COMMIT, FLUSH AND REMOVAL
  lk_lq_retire #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_retire (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmt_valid     (cmt_valid),
      .cmt_thread    (cmt_thread),
      .cmt_kind      (cmt_kind),
      .kill_valid    (kill_valid),
      .kill_rob      (kill_rob),
      .viol_kill     (viol_kill),
      .viol_rob      (viol_rob),
      .flt_walk_ready(flt_walk_ready),
      .alloc_we      (alloc_lq_we),
      .alloc_index   (alloc_lq),
      .alloc_thread  (alloc_thread),
      .alloc_rob     (alloc_rob),
      .alloc_kill    (alloc_kill),
      .lane_kill     (lane_kill),
      .head_slot0    (ring_head0),
      .head_slot1    (ring_head1),
      .pop_count0    (pop_count0),
      .pop_count1    (pop_count1),
      .rollback_valid(rollback_valid),
      .rollback_slots(rollback_slots),
      .entry_live    (entry_live),
      .entry_removing(entry_removing),
      .entry_thread  (entry_thread),
      .entry_rob     (entry_rob),
      .entry_slot    (entry_slot),
      .entry_flt_ins (entry_flt_ins),
      .entry_flt_idx (entry_flt_idx),
      .kill_mask     (kill_mask),
      .pop_mask      (pop_mask),
      .walk_mask     (walk_mask),
      .rm_thread     (rm_thread),
      .rm_flt_valid  (rm_flt_valid),
      .rm_flt_idx    (rm_flt_idx),
      .lq_free       (lq_free)
  );

  // RE-ISSUE
  lk_lq_reissue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_reissue (
      .clk         (clk),
      .rst_n       (rst_n),
      .entry_woken (entry_woken),
      .entry_thread(entry_thread),
      .entry_epoch (entry_epoch),
      .entry_rob   (entry_rob),
      .entry_va    (entry_va),
      .entry_size  (entry_size),
      .entry_signed(entry_signed),
      .entry_split (entry_split),
      .older       (older),
      .kill_mask   (kill_mask),
      .kill_valid  (kill_valid),
      .kill_rob    (kill_rob),
      .viol_kill   (viol_kill),
      .viol_rob    (viol_rob),
      .take_mask   (take_mask),
      .rei_valid   (rei_valid),
      .rei_ready   (rei_ready),
      .rei_thread  (rei_thread),
      .rei_lq      (rei_lq),
      .rei_epoch   (rei_epoch),
      .rei_rob     (rei_rob),
      .rei_va      (rei_va),
      .rei_size    (rei_size),
      .rei_signed  (rei_signed),
      .rei_split   (rei_split)
  );

  // STORE CAM
  lk_lq_scam #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_scam (
      .clk          (clk),
      .rst_n        (rst_n),
      .scam_valid   (scam_valid),
      .scam_thread  (scam_thread),
      .scam_rob     (scam_rob),
      .scam_word    (scam_word),
      .scam_mask    (scam_mask),
      .entry_live   (entry_live),
      .entry_thread (entry_thread),
      .entry_rob    (entry_rob),
      .entry_pc     (entry_pc),
      .entry_exec   (entry_exec),
      .entry_fwd_sq (entry_fwd_sq),
      .entry_word   (entry_word),
      .entry_mask   (entry_mask),
      .entry_fwd_rob(entry_fwd_rob),
      .older        (older),
      .scam_hit     (scam_hit),
      .scam_ld_rob  (scam_ld_rob),
      .scam_ld_pc   (scam_ld_pc)
  );

  // LINE CAM
  lk_lq_lcam #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_lcam (
      .clk             (clk),
      .rst_n           (rst_n),
      .lsnap_valid     (lsnap_valid),
      .lsnap_thread    (lsnap_thread),
      .lsnap_pipe_valid(lsnap_pipe_valid),
      .lsnap_pipe_lq   (lsnap_pipe_lq),
      .lsnap_pipe_half (lsnap_pipe_half),
      .s4_valid        (s4_valid),
      .s4_lq           (s4_lq),
      .s4_epoch        (s4_epoch),
      .s4_half         (s4_half),
      .s4_exec         (s4_exec),
      .lcam_valid      (lcam_valid),
      .lcam_hot        (lcam_hot),
      .lcam_line       (lcam_line),
      .alloc_hot       (alloc_hot),
      .entry_live      (entry_live),
      .entry_thread    (entry_thread),
      .entry_epoch     (entry_epoch),
      .entry_ordered   (entry_ordered),
      .entry_split     (entry_split),
      .entry_exec      (entry_exec),
      .entry_addressed (entry_addressed),
      .entry_word      (entry_word),
      .entry_rob       (entry_rob),
      .entry_pc        (entry_pc),
      .older           (older),
      .lcam_hit        (lcam_hit),
      .lcam_ld_rob     (lcam_ld_rob),
      .lcam_ld_pc      (lcam_ld_pc)
  );

  // OUTPUTS
  assign lq_epoch   = entry_epoch;
  assign lq_rob     = entry_rob;
  assign lq_flt_ins = entry_flt_ins;

endmodule

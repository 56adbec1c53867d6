// Committed store buffer with line drain, fences and atomics.
module lk_sb #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    sq_rel_valid,
    sq_rel_ready,
    sq_rel_pair_ready,
    sq_rel_thread,
    sq_rel_kind,
    sq_rel_amo_op,
    sq_rel_aq,
    sq_rel_rob,
    sq_rel_size,
    sq_rel_word0,
    sq_rel_mask0,
    sq_rel_word1,
    sq_rel_mask1,
    sq_rel_data,

    sb_dc_lock_valid,
    dc_sb_lock_ready,
    sb_dc_lock_entry,
    sb_dc_lock_thread,
    sb_dc_lock_sc,
    sb_dc_lock_line,
    sb_dc_lock_rd_banks,
    dc_sb_lock_rsp_valid,
    dc_sb_lock_rsp_entry,
    dc_sb_lock_rsp_status,
    dc_sb_lock_rsp_data,

    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_entry,
    sb_dc_wr_thread,
    sb_dc_wr_line,
    sb_dc_wr_banks,
    sb_dc_wr_mask,
    sb_dc_wr_data,
    dc_sb_wr_done_valid,
    dc_sb_wr_done_entry,

    sb_own_valid,
    dc_sb_own_ready,
    sb_own_thread,
    sb_own_line,
    dc_sb_own_done_valid,
    dc_sb_own_done_line,

    dc_sb_bank_busy,
    sb_dc_hold_valid,
    sb_dc_hold_line,
    dc_sb_hold_snoop,
    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv,

    sb_lev_valid,
    sb_lev_thread,
    sb_lev_line,
    dis_sb_ready,
    dis_probe_busy,
    dis_probe_done,

    sb_drain_valid,
    sb_drain_thread,
    sb_drain_rob,

    sb_fwd_valid,
    sb_fwd_thread,
    sb_fwd_line,
    sb_fwd_mask,
    sb_fwd_data,
    sb_fwd_atomic,
    sb_fwd_rob,
    sb_fwd_younger,

    ord_valid,
    ord_thread,
    ord_rob,
    ord_data,
    ord_performed_valid,
    ord_performed_thread,
    ord_performed_rob,
    sb_order_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DRAIN STATES AND LOCK ANSWERS
  // Keep these equal to their copies in the other store buffer modules.
  localparam SB_EPOCH_W = 2;
  localparam SB_STATE_W = 3;
  localparam [SB_STATE_W-1:0] SB_IDLE = 3'd0;
  localparam [SB_STATE_W-1:0] SB_LOCKREQ = 3'd1;
  localparam [SB_STATE_W-1:0] SB_WRREADY = 3'd5;
  localparam [SB_STATE_W-1:0] SB_WRWAIT = 3'd6;
  localparam [SB_STATE_W-1:0] SB_AMOEXEC = 3'd7;
  localparam SB_RSP_W = 2;

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam DATA_W = 8 * LK_LINE_BYTES;

  input wire clk;
  input wire rst_n;

  // SQ RELEASE
  input wire sq_rel_valid;
  output wire [LK_THREADS-1:0] sq_rel_ready;  // per thread, room for one entry
  output wire [LK_THREADS-1:0] sq_rel_pair_ready;  // per thread, room for two
  input wire [LK_TID_W-1:0] sq_rel_thread;
  input wire [LK_KIND_W-1:0] sq_rel_kind;
  input wire [LK_AMO_OP_W-1:0] sq_rel_amo_op;
  input wire sq_rel_aq;
  input wire [LK_ROB_W-1:0] sq_rel_rob;
  input wire [LK_SIZE_W-1:0] sq_rel_size;
  input wire [WORD_W-1:0] sq_rel_word0;
  input wire [LK_WORD_BYTES-1:0] sq_rel_mask0;
  input wire [WORD_W-1:0] sq_rel_word1;
  input wire [LK_WORD_BYTES-1:0] sq_rel_mask1;
  input wire [LK_XLEN-1:0] sq_rel_data;

  // LOCK REQUEST AND ANSWER
  output wire sb_dc_lock_valid;
  input wire dc_sb_lock_ready;
  output wire [BW-1:0] sb_dc_lock_entry;
  output wire [LK_TID_W-1:0] sb_dc_lock_thread;
  output wire sb_dc_lock_sc;
  output wire [LW-1:0] sb_dc_lock_line;
  output wire [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  input wire dc_sb_lock_rsp_valid;
  input wire [BW-1:0] dc_sb_lock_rsp_entry;
  input wire [SB_RSP_W-1:0] dc_sb_lock_rsp_status;
  input wire [DATA_W-1:0] dc_sb_lock_rsp_data;

  // WRITE REQUEST AND DONE
  output wire sb_dc_wr_valid;
  input wire dc_sb_wr_ready;
  output wire [BW-1:0] sb_dc_wr_entry;
  output wire [LK_TID_W-1:0] sb_dc_wr_thread;
  output wire [LW-1:0] sb_dc_wr_line;
  output wire [LK_BANKS-1:0] sb_dc_wr_banks;
  output wire [LK_LINE_BYTES-1:0] sb_dc_wr_mask;
  output wire [DATA_W-1:0] sb_dc_wr_data;
  input wire dc_sb_wr_done_valid;
  input wire [BW-1:0] dc_sb_wr_done_entry;

  // OWNERSHIP
  output wire sb_own_valid;
  input wire [LK_THREADS-1:0] dc_sb_own_ready;
  output wire [LK_TID_W-1:0] sb_own_thread;
  output wire [LW-1:0] sb_own_line;
  input wire dc_sb_own_done_valid;
  input wire [LW-1:0] dc_sb_own_done_line;

  // L1 HINTS, HOLDS AND LINE EVENTS
  input wire [LK_BANKS-1:0] dc_sb_bank_busy;
  output wire [LK_THREADS-1:0] sb_dc_hold_valid;
  output wire [LK_THREADS*LW-1:0] sb_dc_hold_line;
  input wire [LK_THREADS-1:0] dc_sb_hold_snoop;
  input wire dc_sb_lev_valid;
  input wire [LW-1:0] dc_sb_lev_line;
  input wire dc_sb_lev_inv;

  output wire sb_lev_valid;
  output wire [LK_TID_W-1:0] sb_lev_thread;
  output wire [LW-1:0] sb_lev_line;
  input wire dis_sb_ready;
  input wire [LK_THREADS*LK_PROBE_QUEUE-1:0] dis_probe_busy;
  input wire [LK_PROBE_QUEUE-1:0] dis_probe_done;

  // DRAINED EVENT
  output wire sb_drain_valid;
  output wire [LK_TID_W-1:0] sb_drain_thread;
  output wire [LK_ROB_W-1:0] sb_drain_rob;

  // FORWARDING VIEW
  output wire [B-1:0] sb_fwd_valid;
  output wire [B*LK_TID_W-1:0] sb_fwd_thread;
  output wire [B*LW-1:0] sb_fwd_line;
  output wire [B*LK_LINE_BYTES-1:0] sb_fwd_mask;
  output wire [B*DATA_W-1:0] sb_fwd_data;
  output wire [B-1:0] sb_fwd_atomic;
  output wire [B*LK_ROB_W-1:0] sb_fwd_rob;
  output wire [B*B-1:0] sb_fwd_younger;

  // ORDERED COMPLETION
  output wire ord_valid;
  output wire [LK_TID_W-1:0] ord_thread;
  output wire [LK_ROB_W-1:0] ord_rob;
  output wire [LK_XLEN-1:0] ord_data;
  output wire ord_performed_valid;  // fence or acquire performed, to the LQ
  output wire [LK_TID_W-1:0] ord_performed_thread;
  output wire [LK_ROB_W-1:0] ord_performed_rob;
  output wire [LK_THREADS-1:0] sb_order_busy;

  genvar e;
  genvar f;

  // ENTRY STATE
  wire [B-1:0] ent_valid;
  wire [B-1:0] ent_thread;
  wire [B*LK_KIND_W-1:0] ent_kind;
  wire [B*LK_AMO_OP_W-1:0] ent_amo_op;
  wire [B*LK_SIZE_W-1:0] ent_size;
  wire [B-1:0] ent_aq;
  wire [B*LK_ROB_W-1:0] ent_rob;
  wire [B*LW-1:0] ent_line;
  wire [B*SB_EPOCH_W-1:0] ent_epoch;
  wire [B-1:0] ent_open;
  wire [B*SB_STATE_W-1:0] ent_state;
  wire [B*LK_LINE_BYTES-1:0] ent_mask;
  wire [B*DATA_W-1:0] ent_data;
  wire [B-1:0] ent_no_write;

  wire [B-1:0] ent_atomic;
  wire [B-1:0] ent_lr;
  wire [B-1:0] ent_sc;
  wire [B*LK_BANKS-1:0] ent_banks;  // doublewords with any byte
  wire [B*LK_BANKS-1:0] ent_partial;  // doublewords with some but not all bytes
  wire [B-1:0] ent_idle;
  wire [B-1:0] drain_idle;
  wire [B-1:0] ent_inflight;
  wire [B-1:0] ent_locked;  // lock requested or granted, write not sent

  wire [B*B-1:0] older;  // row e marks the entries older than e
  wire [B*B-1:0] same_line;

  // RELEASE BEING APPLIED
  wire r1_valid;
  wire [LK_TID_W-1:0] r1_thread;
  wire [LK_KIND_W-1:0] r1_kind;
  wire [LK_AMO_OP_W-1:0] r1_amo_op;
  wire r1_aq;
  wire [LK_ROB_W-1:0] r1_rob;
  wire [LK_SIZE_W-1:0] r1_size;
  wire r1_fence;
  wire r1_ordering;
  wire [SB_EPOCH_W-1:0] r1_epoch;
  wire [DATA_W-1:0] r1_line_data;
  wire [LW-1:0] line_a;
  wire [LW-1:0] line_b;
  wire [LK_LINE_BYTES-1:0] mask_a;
  wire [LK_LINE_BYTES-1:0] mask_b;
  wire [B-1:0] merge_a;
  wire [B-1:0] merge_b;
  wire [B-1:0] alloc_a;
  wire [B-1:0] alloc_b;
  wire [B-1:0] close;
  wire [B-1:0] r1_hit;
  wire [LK_THREADS*SB_EPOCH_W-1:0] epoch;

  // DRAIN, ATOMIC AND HOLD STATE
  wire [B-1:0] pick;
  wire [BW-1:0] pick_index;
  wire [B-1:0] rsp_we;
  wire [B-1:0] reopen_ok;
  wire [B-1:0] own_sent;
  wire [B-1:0] wr_sent;
  wire [B-1:0] done;
  wire done_write;
  wire [LK_TID_W-1:0] done_thread;
  wire [LW-1:0] done_line;

  wire amo_busy;
  wire [BW-1:0] amo_entry;
  wire [LK_TID_W-1:0] amo_thread;
  wire amo_aq;
  wire [LK_ROB_W-1:0] amo_rob;
  wire amo_result;
  wire [LK_XLEN-1:0] amo_value;
  wire amo_exec;
  wire amo_is_lr;
  wire amo_is_sc;
  wire [LW-1:0] amo_line_addr;
  wire amo_write;
  wire [LK_XLEN-1:0] amo_data;
  wire [B*LK_XLEN-1:0] ent_data0;
  wire [B-1:0] amo_we;
  wire amo_send;

  wire [LK_THREADS-1:0] resv_valid;
  wire [LK_THREADS*LW-1:0] resv_line;
  wire [LK_THREADS-1:0] yield_valid;
  wire [LK_THREADS*LW-1:0] yield_line;
  wire [LK_THREADS-1:0] yield_set;

  // RELEASE AND MERGE
  lk_sb_release #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .sq_rel_valid     (sq_rel_valid),
      .sq_rel_ready     (sq_rel_ready),
      .sq_rel_pair_ready(sq_rel_pair_ready),
      .sq_rel_thread    (sq_rel_thread),
      .sq_rel_kind      (sq_rel_kind),
      .sq_rel_amo_op    (sq_rel_amo_op),
      .sq_rel_aq        (sq_rel_aq),
      .sq_rel_rob       (sq_rel_rob),
      .sq_rel_size      (sq_rel_size),
      .sq_rel_word0     (sq_rel_word0),
      .sq_rel_mask0     (sq_rel_mask0),
      .sq_rel_word1     (sq_rel_word1),
      .sq_rel_mask1     (sq_rel_mask1),
      .sq_rel_data      (sq_rel_data),
      .epoch            (epoch),
      .ent_valid        (ent_valid),
      .ent_thread       (ent_thread),
      .ent_line         (ent_line),
      .ent_epoch        (ent_epoch),
      .ent_open         (ent_open),
      .ent_locked       (ent_locked),
      .ent_banks        (ent_banks),
      .done             (done),
      .r1_valid         (r1_valid),
      .r1_thread        (r1_thread),
      .r1_kind          (r1_kind),
      .r1_amo_op        (r1_amo_op),
      .r1_aq            (r1_aq),
      .r1_rob           (r1_rob),
      .r1_size          (r1_size),
      .r1_fence         (r1_fence),
      .r1_ordering      (r1_ordering),
      .r1_epoch         (r1_epoch),
      .r1_line_data     (r1_line_data),
      .line_a           (line_a),
      .line_b           (line_b),
      .mask_a           (mask_a),
      .mask_b           (mask_b),
      .merge_a          (merge_a),
      .merge_b          (merge_b),
      .alloc_a          (alloc_a),
      .alloc_b          (alloc_b),
      .close            (close),
      .r1_hit           (r1_hit),
      .older            (older),
      .same_line        (same_line)
  );

  // ENTRIES
  generate
    for (e = 0; e < B; e = e + 1) begin : g_entry
      lk_sb_entry #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc_we      (alloc_a[e] || alloc_b[e]),
          .alloc_thread  (r1_thread),
          .alloc_kind    (r1_kind),
          .alloc_amo_op  (r1_amo_op),
          .alloc_size    (r1_size),
          .alloc_aq      (r1_aq),
          .alloc_rob     (r1_rob),
          .alloc_line    (alloc_a[e] ? line_a : line_b),
          .alloc_epoch   (r1_epoch),
          .alloc_mask    (alloc_a[e] ? mask_a : mask_b),
          .alloc_data    (r1_line_data),
          .merge_we      (merge_a[e] || merge_b[e]),
          .merge_rob     (r1_rob),
          .merge_mask    (merge_a[e] ? mask_a : mask_b),
          .merge_data    (r1_line_data),
          .close         (close[e]),
          .pick          (pick[e]),
          .rsp_we        (rsp_we[e]),
          .rsp_status    (dc_sb_lock_rsp_status),
          .rsp_data      (dc_sb_lock_rsp_data),
          .reopen_ok     (reopen_ok[e]),
          .own_sent      (own_sent[e]),
          .own_done_valid(dc_sb_own_done_valid),
          .own_done_line (dc_sb_own_done_line),
          .amo_we        (amo_we[e]),
          .amo_write     (amo_write),
          .amo_data      (amo_data),
          .banks         (ent_banks[e*LK_BANKS+:LK_BANKS]),
          .wr_sent       (wr_sent[e]),
          .done          (done[e]),
          .valid         (ent_valid[e]),
          .thread        (ent_thread[e]),
          .kind          (ent_kind[e*LK_KIND_W+:LK_KIND_W]),
          .amo_op        (ent_amo_op[e*LK_AMO_OP_W+:LK_AMO_OP_W]),
          .size          (ent_size[e*LK_SIZE_W+:LK_SIZE_W]),
          .aq            (ent_aq[e]),
          .rob           (ent_rob[e*LK_ROB_W+:LK_ROB_W]),
          .line          (ent_line[e*LW+:LW]),
          .epoch         (ent_epoch[e*SB_EPOCH_W+:SB_EPOCH_W]),
          .open          (ent_open[e]),
          .state         (ent_state[e*SB_STATE_W+:SB_STATE_W]),
          .mask          (ent_mask[e*LK_LINE_BYTES+:LK_LINE_BYTES]),
          .data          (ent_data[e*DATA_W+:DATA_W]),
          .no_write      (ent_no_write[e])
      );

      wire [SB_STATE_W-1:0] state = ent_state[e*SB_STATE_W+:SB_STATE_W];
      wire [ LK_KIND_W-1:0] kind = ent_kind[e*LK_KIND_W+:LK_KIND_W];

      assign ent_atomic[e] = (kind != LK_KIND_STORE);
      assign ent_lr[e] = (kind == LK_KIND_LR);
      assign ent_sc[e] = (kind == LK_KIND_SC);
      assign ent_data0[e*LK_XLEN+:LK_XLEN] = ent_data[e*DATA_W+:LK_XLEN];
      assign ent_idle[e] = ent_valid[e] && (state == SB_IDLE);

      // Hold back an atomic that took the entry of the one whose result waits to be sent,
      // because the drain pick would take it for the running atomic.
      assign drain_idle[e] = ent_idle[e] && !(ent_atomic[e] && amo_result && (amo_entry == e));
      assign ent_inflight[e] = ent_valid[e] && ((state == SB_LOCKREQ) || (state == SB_WRREADY) ||
          (state == SB_WRWAIT) || (state == SB_AMOEXEC));
      assign ent_locked[e] = ent_valid[e] && ((state == SB_LOCKREQ) || (state == SB_WRREADY));

      for (f = 0; f < LK_BANKS; f = f + 1) begin : g_bank
        wire [7:0] bytes = ent_mask[e*LK_LINE_BYTES+8*f+:8];
        assign ent_banks[e*LK_BANKS+f]   = |bytes;
        assign ent_partial[e*LK_BANKS+f] = (|bytes) && !(&bytes);
      end
    end
  endgenerate

  // DRAIN
  lk_sb_drain #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_drain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ent_valid           (ent_valid),
      .ent_thread          (ent_thread),
      .ent_rob             (ent_rob),
      .ent_line            (ent_line),
      .ent_epoch           (ent_epoch),
      .ent_state           (ent_state),
      .ent_mask            (ent_mask),
      .ent_data            (ent_data),
      .ent_no_write        (ent_no_write),
      .ent_atomic          (ent_atomic),
      .ent_lr              (ent_lr),
      .ent_sc              (ent_sc),
      .ent_banks           (ent_banks),
      .ent_partial         (ent_partial),
      .ent_idle            (drain_idle),
      .ent_inflight        (ent_inflight),
      .older               (older),
      .same_line           (same_line),
      .r1_hit              (r1_hit),
      .amo_busy            (amo_busy),
      .amo_entry           (amo_entry),
      .yield_valid         (yield_valid),
      .yield_line          (yield_line),
      .yield_set           (yield_set),
      .pick                (pick),
      .pick_index          (pick_index),
      .reopen_ok           (reopen_ok),
      .rsp_we              (rsp_we),
      .own_sent            (own_sent),
      .wr_sent             (wr_sent),
      .done                (done),
      .done_write          (done_write),
      .done_thread         (done_thread),
      .done_line           (done_line),
      .sb_dc_lock_valid    (sb_dc_lock_valid),
      .dc_sb_lock_ready    (dc_sb_lock_ready),
      .sb_dc_lock_entry    (sb_dc_lock_entry),
      .sb_dc_lock_thread   (sb_dc_lock_thread),
      .sb_dc_lock_sc       (sb_dc_lock_sc),
      .sb_dc_lock_line     (sb_dc_lock_line),
      .sb_dc_lock_rd_banks (sb_dc_lock_rd_banks),
      .dc_sb_lock_rsp_valid(dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry(dc_sb_lock_rsp_entry),
      .sb_dc_wr_valid      (sb_dc_wr_valid),
      .dc_sb_wr_ready      (dc_sb_wr_ready),
      .sb_dc_wr_entry      (sb_dc_wr_entry),
      .sb_dc_wr_thread     (sb_dc_wr_thread),
      .sb_dc_wr_line       (sb_dc_wr_line),
      .sb_dc_wr_banks      (sb_dc_wr_banks),
      .sb_dc_wr_mask       (sb_dc_wr_mask),
      .sb_dc_wr_data       (sb_dc_wr_data),
      .dc_sb_wr_done_valid (dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry (dc_sb_wr_done_entry),
      .sb_own_valid        (sb_own_valid),
      .dc_sb_own_ready     (dc_sb_own_ready),
      .sb_own_thread       (sb_own_thread),
      .sb_own_line         (sb_own_line),
      .dc_sb_bank_busy     (dc_sb_bank_busy),
      .dis_sb_ready        (dis_sb_ready),
      .sb_lev_valid        (sb_lev_valid),
      .sb_lev_thread       (sb_lev_thread),
      .sb_lev_line         (sb_lev_line),
      .sb_drain_valid      (sb_drain_valid),
      .sb_drain_thread     (sb_drain_thread),
      .sb_drain_rob        (sb_drain_rob)
  );

  // ATOMIC UNIT
  lk_sb_atomic #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_atomic (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pick                 (pick),
      .pick_index           (pick_index),
      .ent_valid            (ent_valid),
      .ent_thread           (ent_thread),
      .ent_kind             (ent_kind),
      .ent_amo_op           (ent_amo_op),
      .ent_size             (ent_size),
      .ent_aq               (ent_aq),
      .ent_rob              (ent_rob),
      .ent_line             (ent_line),
      .ent_state            (ent_state),
      .ent_mask             (ent_mask),
      .ent_data0            (ent_data0),
      .ent_atomic           (ent_atomic),
      .ent_banks            (ent_banks),
      .rsp_we               (rsp_we),
      .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data  (dc_sb_lock_rsp_data),
      .done                 (done),
      .resv_valid           (resv_valid),
      .resv_line            (resv_line),
      .amo_send             (amo_send),
      .amo_busy             (amo_busy),
      .amo_entry            (amo_entry),
      .amo_thread           (amo_thread),
      .amo_aq               (amo_aq),
      .amo_rob              (amo_rob),
      .amo_result           (amo_result),
      .amo_value            (amo_value),
      .amo_exec             (amo_exec),
      .amo_is_lr            (amo_is_lr),
      .amo_is_sc            (amo_is_sc),
      .amo_line_addr        (amo_line_addr),
      .amo_write            (amo_write),
      .amo_data             (amo_data),
      .amo_we               (amo_we)
  );

  // RESERVATIONS AND HOLDS
  lk_sb_hold #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .amo_exec        (amo_exec),
      .amo_is_lr       (amo_is_lr),
      .amo_is_sc       (amo_is_sc),
      .amo_thread      (amo_thread),
      .amo_line_addr   (amo_line_addr),
      .done_write      (done_write),
      .done_thread     (done_thread),
      .done_line       (done_line),
      .dc_sb_hold_snoop(dc_sb_hold_snoop),
      .dc_sb_lev_valid (dc_sb_lev_valid),
      .dc_sb_lev_line  (dc_sb_lev_line),
      .dc_sb_lev_inv   (dc_sb_lev_inv),
      .resv_valid      (resv_valid),
      .resv_line       (resv_line),
      .hold_valid      (sb_dc_hold_valid),
      .hold_line       (sb_dc_hold_line),
      .yield_valid     (yield_valid),
      .yield_line      (yield_line),
      .yield_set       (yield_set)
  );

  // ORDERED COMPLETION
  lk_sb_order #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_order (
      .clk                 (clk),
      .rst_n               (rst_n),
      .r1_valid            (r1_valid),
      .r1_thread           (r1_thread),
      .r1_fence            (r1_fence),
      .r1_ordering         (r1_ordering),
      .r1_rob              (r1_rob),
      .ent_valid           (ent_valid),
      .ent_thread          (ent_thread),
      .ent_atomic          (ent_atomic),
      .ent_aq              (ent_aq),
      .amo_busy            (amo_busy),
      .amo_result          (amo_result),
      .amo_thread          (amo_thread),
      .amo_aq              (amo_aq),
      .amo_rob             (amo_rob),
      .amo_value           (amo_value),
      .amo_send            (amo_send),
      .dis_probe_busy      (dis_probe_busy),
      .dis_probe_done      (dis_probe_done),
      .epoch               (epoch),
      .ord_valid           (ord_valid),
      .ord_thread          (ord_thread),
      .ord_rob             (ord_rob),
      .ord_data            (ord_data),
      .ord_performed_valid (ord_performed_valid),
      .ord_performed_thread(ord_performed_thread),
      .ord_performed_rob   (ord_performed_rob),
      .sb_order_busy       (sb_order_busy)
  );

  // FORWARDING VIEW
  assign sb_fwd_valid = ent_valid;
  assign sb_fwd_thread = ent_thread;
  assign sb_fwd_line = ent_line;
  assign sb_fwd_mask = ent_mask;
  assign sb_fwd_data = ent_data;
  assign sb_fwd_atomic = ent_atomic;
  assign sb_fwd_rob = ent_rob;
  assign sb_fwd_younger = older;

endmodule

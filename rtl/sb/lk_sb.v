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
    dis_probe_pending,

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
    sb_order_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DRAIN STATES AND LOCK ANSWERS
  // The same values are declared in lk_sb_entry.
  localparam SB_EPOCH_W = 2;
  localparam SB_STATE_W = 3;
  localparam [SB_STATE_W-1:0] SB_IDLE = 3'd0;
  localparam [SB_STATE_W-1:0] SB_LOCKREQ = 3'd1;
  localparam [SB_STATE_W-1:0] SB_OWNREQ = 3'd2;
  localparam [SB_STATE_W-1:0] SB_WRREADY = 3'd5;
  localparam [SB_STATE_W-1:0] SB_WRWAIT = 3'd6;
  localparam [SB_STATE_W-1:0] SB_AMOEXEC = 3'd7;
  localparam SB_RSP_W = 2;
  localparam [SB_RSP_W-1:0] SB_RSP_GRANT = 2'd0;

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam DATA_W = 8 * LK_LINE_BYTES;
  localparam CNT_W = BW + 1;
  localparam [CNT_W-1:0] REL_THREAD_ROOM = LK_SB_THREAD_MAX - 2;
  localparam [CNT_W-1:0] REL_FREE_ROOM = 2;
  localparam [1:0] MAX_WRITES = 2;

  input wire clk;
  input wire rst_n;

  // SQ RELEASE
  input wire sq_rel_valid;
  output reg sq_rel_ready;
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
  output reg sb_dc_lock_valid;
  input wire dc_sb_lock_ready;
  output reg [BW-1:0] sb_dc_lock_entry;
  output reg [LK_TID_W-1:0] sb_dc_lock_thread;
  output reg [LW-1:0] sb_dc_lock_line;
  output reg [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  input wire dc_sb_lock_rsp_valid;
  input wire [BW-1:0] dc_sb_lock_rsp_entry;
  input wire [SB_RSP_W-1:0] dc_sb_lock_rsp_status;
  input wire [DATA_W-1:0] dc_sb_lock_rsp_data;

  // WRITE REQUEST AND DONE
  output reg sb_dc_wr_valid;
  input wire dc_sb_wr_ready;
  output reg [BW-1:0] sb_dc_wr_entry;
  output reg [LK_TID_W-1:0] sb_dc_wr_thread;
  output reg [LW-1:0] sb_dc_wr_line;
  output reg [LK_BANKS-1:0] sb_dc_wr_banks;
  output reg [LK_LINE_BYTES-1:0] sb_dc_wr_mask;
  output reg [DATA_W-1:0] sb_dc_wr_data;
  input wire dc_sb_wr_done_valid;
  input wire [BW-1:0] dc_sb_wr_done_entry;

  // OWNERSHIP
  output reg sb_own_valid;
  input wire dc_sb_own_ready;
  output reg [LK_TID_W-1:0] sb_own_thread;
  output reg [LW-1:0] sb_own_line;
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

  output reg sb_lev_valid;
  output reg [LK_TID_W-1:0] sb_lev_thread;
  output reg [LW-1:0] sb_lev_line;
  input wire dis_sb_ready;
  input wire [LK_THREADS-1:0] dis_probe_pending;

  // DRAINED EVENT
  output reg sb_drain_valid;
  output reg [LK_TID_W-1:0] sb_drain_thread;
  output reg [LK_ROB_W-1:0] sb_drain_rob;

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
  output reg ord_valid;
  output reg [LK_TID_W-1:0] ord_thread;
  output reg [LK_ROB_W-1:0] ord_rob;
  output reg [LK_XLEN-1:0] ord_data;
  output reg [LK_THREADS-1:0] sb_order_busy;

  integer i;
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
  wire [B*LK_BANKS-1:0] ent_banks;  // doublewords with any byte
  wire [B*LK_BANKS-1:0] ent_partial;  // doublewords with some but not all bytes
  wire [B-1:0] ent_idle;
  wire [B-1:0] ent_inflight;

  reg [B-1:0] older_q[0:B-1];  // bit f of row e: entry f is older than entry e
  reg [B-1:0] same_line_q[0:B-1];

  // RELEASE REGISTER
  reg r1_valid;
  reg [LK_TID_W-1:0] r1_thread;
  reg [LK_KIND_W-1:0] r1_kind;
  reg [LK_AMO_OP_W-1:0] r1_amo_op;
  reg r1_aq;
  reg [LK_ROB_W-1:0] r1_rob;
  reg [LK_SIZE_W-1:0] r1_size;
  reg [WORD_W-1:0] r1_word0;
  reg [LK_WORD_BYTES-1:0] r1_mask0;
  reg [WORD_W-1:0] r1_word1;
  reg [LK_WORD_BYTES-1:0] r1_mask1;
  reg [LK_XLEN-1:0] r1_data;

  wire release_fire = sq_rel_valid && sq_rel_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= release_fire;
  end

  always @(posedge clk) begin
    if (release_fire) begin
      r1_thread <= sq_rel_thread;
      r1_kind <= sq_rel_kind;
      r1_amo_op <= sq_rel_amo_op;
      r1_aq <= sq_rel_aq;
      r1_rob <= sq_rel_rob;
      r1_size <= sq_rel_size;
      r1_word0 <= sq_rel_word0;
      r1_mask0 <= sq_rel_mask0;
      r1_word1 <= sq_rel_word1;
      r1_mask1 <= sq_rel_mask1;
      r1_data <= sq_rel_data;
    end
  end

  // RELEASE DECODE
  reg [SB_EPOCH_W-1:0] epoch_q[0:LK_THREADS-1];

  wire r1_fence = (r1_kind == LK_KIND_FENCE);
  wire r1_store = (r1_kind == LK_KIND_STORE);
  wire r1_atomic = !r1_fence && !r1_store;
  wire r1_ordering = r1_fence || (r1_atomic && r1_aq);
  wire [LW-1:0] line_a = r1_word0[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  wire [LW-1:0] line_b = r1_word1[WORD_W-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
  wire [2:0] word_a = r1_word0[2:0];
  wire [2:0] word_b = r1_word1[2:0];
  wire half_b = (r1_mask1 != {LK_WORD_BYTES{1'b0}});
  wire two_lines = half_b && (line_b != line_a);
  wire [LK_LINE_BYTES-1:0] half_mask_a = {{(LK_LINE_BYTES - 8) {1'b0}}, r1_mask0} << (8 * word_a);
  wire [LK_LINE_BYTES-1:0] half_mask_b = {{(LK_LINE_BYTES - 8) {1'b0}}, r1_mask1} << (8 * word_b);
  wire [LK_LINE_BYTES-1:0] mask_a = half_mask_a | (two_lines ? {LK_LINE_BYTES{1'b0}} : half_mask_b);
  wire [LK_LINE_BYTES-1:0] mask_b = half_mask_b;
  wire [DATA_W-1:0] r1_line_data = {LK_WORDS_PER_LINE{r1_data}};
  wire [SB_EPOCH_W-1:0] r1_epoch = epoch_q[r1_thread];
  wire update_a = r1_valid && !r1_fence;
  wire update_b = r1_valid && !r1_fence && two_lines;

  // LINE COMPARES
  wire [B-1:0] hit_a;
  wire [B-1:0] hit_b;
  wire [B-1:0] merge_a;
  wire [B-1:0] merge_b;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_compare
      wire mergeable = ent_open[e] && (ent_thread[e] == r1_thread) &&
          (ent_epoch[e*SB_EPOCH_W+:SB_EPOCH_W] == r1_epoch) && r1_store;
      assign hit_a[e]   = ent_valid[e] && (ent_line[e*LW+:LW] == line_a);
      assign hit_b[e]   = ent_valid[e] && (ent_line[e*LW+:LW] == line_b);
      assign merge_a[e] = update_a && hit_a[e] && mergeable;
      assign merge_b[e] = update_b && hit_b[e] && mergeable;
    end
  endgenerate

  wire [B-1:0] r1_hit = ({B{update_a}} & hit_a) | ({B{update_b}} & hit_b);

  // FREE ENTRY PICKS
  // Line A takes the lowest free entry and line B the highest, so they never collide.
  // The release ready guarantees two free entries.
  wire need_a = update_a && !(|merge_a);
  wire need_b = update_b && !(|merge_b);
  wire [B-1:0] free = ~ent_valid;
  wire [B-1:0] free_low = free & ~(free - 1'b1);
  reg [B-1:0] free_high;

  always @(*) begin
    free_high = {B{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (free[i]) free_high = {{(B - 1) {1'b0}}, 1'b1} << i;
    end
  end

  wire [B-1:0] alloc_a = need_a ? free_low : {B{1'b0}};
  wire [B-1:0] alloc_b = need_b ? free_high : {B{1'b0}};
  wire [B-1:0] alloc_we = alloc_a | alloc_b;

  // AGE AND LINE MATRICES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < B; i = i + 1) begin
        older_q[i] <= {B{1'b0}};
        same_line_q[i] <= {B{1'b0}};
      end
    end else begin
      for (i = 0; i < B; i = i + 1) begin
        if (alloc_a[i]) begin
          older_q[i] <= ent_valid;
          same_line_q[i] <= hit_a;
        end else if (alloc_b[i]) begin
          older_q[i] <= ent_valid | alloc_a;
          same_line_q[i] <= hit_b;
        end else begin
          older_q[i] <= older_q[i] & ~alloc_we;
          same_line_q[i] <= (same_line_q[i] & ~alloc_we) |
              (alloc_a & {B{hit_a[i]}}) | (alloc_b & {B{hit_b[i]}});
        end
      end
    end
  end

  // FENCE EPOCHS AND PENDING FENCES
  reg [LK_THREADS-1:0] fence_pending_q;
  reg [LK_ROB_W-1:0] fence_rob_q[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] fence_send;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        epoch_q[i] <= {SB_EPOCH_W{1'b0}};
        fence_rob_q[i] <= {LK_ROB_W{1'b0}};
      end
      fence_pending_q <= {LK_THREADS{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        if (fence_send[i]) fence_pending_q[i] <= 1'b0;
        if (r1_valid && r1_fence && r1_thread == i[LK_TID_W-1:0]) begin
          epoch_q[i] <= epoch_q[i] + 1'b1;
          fence_pending_q[i] <= 1'b1;
          fence_rob_q[i] <= r1_rob;
        end
      end
    end
  end

  // ENTRIES
  wire [B-1:0] pick;
  wire [B-1:0] rsp_we;
  wire [B-1:0] reopen_ok;
  wire [B-1:0] own_sent;
  wire [B-1:0] amo_we;
  wire amo_write;
  wire [DATA_W-1:0] amo_data;
  wire [B-1:0] wr_sent;
  wire [B-1:0] done;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_entry
      lk_sb_entry #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc_we      (alloc_we[e]),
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
      assign ent_idle[e] = ent_valid[e] && (state == SB_IDLE);
      assign ent_inflight[e] = ent_valid[e] && ((state == SB_LOCKREQ) || (state == SB_WRREADY) ||
          (state == SB_WRWAIT) || (state == SB_AMOEXEC));

      for (f = 0; f < LK_BANKS; f = f + 1) begin : g_bank
        wire [7:0] bytes = ent_mask[e*LK_LINE_BYTES+8*f+:8];
        assign ent_banks[e*LK_BANKS+f]   = |bytes;
        assign ent_partial[e*LK_BANKS+f] = (|bytes) && !(&bytes);
      end
    end
  endgenerate

  // DRAIN CONDITIONS
  // Each condition is an AND-OR of one matrix row, so no line compare sits in the select.
  reg amo_busy_q;
  reg [BW-1:0] amo_entry_q;
  reg [LK_THREADS-1:0] yield_valid_q;  // per thread whose hold ended
  reg [LK_THREADS*LW-1:0] yield_line_q;

  wire [B-1:0] candidate;
  wire [B-1:0] preferred;
  wire [B-1:0] older_thread[0:B-1];

  generate
    for (e = 0; e < B; e = e + 1) begin : g_cond
      wire [B-1:0] same_thread = ent_thread[e] ? ent_thread : ~ent_thread;
      wire [B-1:0] other_epoch;
      for (f = 0; f < B; f = f + 1) begin : g_epoch
        assign other_epoch[f] = (ent_epoch[f*SB_EPOCH_W+:SB_EPOCH_W] !=
            ent_epoch[e*SB_EPOCH_W+:SB_EPOCH_W]);
      end
      assign older_thread[e] = older_q[e] & ent_valid & same_thread;

      wire epoch_oldest = !(|(older_thread[e] & other_epoch));
      wire line_oldest = !(|(older_thread[e] & same_line_q[e]));
      wire line_free = !(|(same_line_q[e] & ent_inflight));
      wire yielded = (yield_valid_q[0] && yield_line_q[0+:LW] == ent_line[e*LW+:LW]) ||
          (yield_valid_q[1] && yield_line_q[LW+:LW] == ent_line[e*LW+:LW]);
      wire store_ok = !ent_atomic[e] && epoch_oldest && line_oldest;
      wire atomic_ok = ent_atomic[e] && !(|older_thread[e]) && (!amo_busy_q || amo_entry_q == e) &&
          !(ent_lr[e] && yielded);

      assign candidate[e] = ent_idle[e] && line_free && !r1_hit[e] && (store_ok || atomic_ok);
      assign preferred[e] = candidate[e] && !(|(ent_banks[e*LK_BANKS+:LK_BANKS] & dc_sb_bank_busy));

      // A store that arrived while the line was being requested took a younger entry,
      // which stays the open one.
      wire [B-1:0] younger_line;
      for (f = 0; f < B; f = f + 1) begin : g_younger
        assign younger_line[f] = older_q[f][e] && same_line_q[e][f] && ent_valid[f] &&
            (ent_thread[f] == ent_thread[e]);
      end
      assign reopen_ok[e] = !(|younger_line) && !r1_hit[e];
    end
  endgenerate

  // DRAIN SELECT
  reg pick_rr_q;
  wire [B-1:0] pick_oldest[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] pick_any;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_thread_pick
      wire [B-1:0] in_thread = (e == 0) ? ~ent_thread : ent_thread;
      wire [B-1:0] thread_pref = preferred & in_thread;
      wire [B-1:0] thread_cand = candidate & in_thread;
      wire [B-1:0] pool = (|thread_pref) ? thread_pref : thread_cand;
      for (f = 0; f < B; f = f + 1) begin : g_oldest
        assign pick_oldest[e][f] = pool[f] && !(|(pool & older_q[f]));
      end
      assign pick_any[e] = |thread_cand;
    end
  endgenerate

  wire pick_thread = (pick_any[0] && pick_any[1]) ? !pick_rr_q : pick_any[1];
  wire lock_load = (|pick_any) && (!sb_dc_lock_valid || dc_sb_lock_ready);
  assign pick = lock_load ? pick_oldest[pick_thread] : {B{1'b0}};

  reg [BW-1:0] pick_index;
  reg [LW-1:0] pick_line;
  reg [LK_BANKS-1:0] pick_rd_banks;

  always @(*) begin
    pick_index = {BW{1'b0}};
    pick_line = {LW{1'b0}};
    pick_rd_banks = {LK_BANKS{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (pick_oldest[pick_thread][i]) begin
        pick_index = pick_index | i[BW-1:0];
        pick_line = pick_line | ent_line[i*LW+:LW];
        pick_rd_banks = pick_rd_banks | (ent_atomic[i] ? ent_banks[i*LK_BANKS+:LK_BANKS] :
            ent_partial[i*LK_BANKS+:LK_BANKS]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_dc_lock_valid <= 1'b0;
      pick_rr_q <= 1'b0;
    end else begin
      if (dc_sb_lock_ready) sb_dc_lock_valid <= 1'b0;
      if (lock_load) begin
        sb_dc_lock_valid <= 1'b1;
        pick_rr_q <= pick_thread;
      end
    end
  end

  always @(posedge clk) begin
    if (lock_load) begin
      sb_dc_lock_entry <= pick_index;
      sb_dc_lock_thread <= pick_thread;
      sb_dc_lock_line <= pick_line;
      sb_dc_lock_rd_banks <= pick_rd_banks;
    end
  end

  // LOCK ANSWER
  generate
    for (e = 0; e < B; e = e + 1) begin : g_rsp
      assign rsp_we[e] = dc_sb_lock_rsp_valid && (dc_sb_lock_rsp_entry == e);
    end
  endgenerate

  // OWNERSHIP REQUEST
  wire [B-1:0] own_cand;
  wire [B-1:0] own_oldest;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_own
      assign own_cand[e]   = ent_valid[e] && (ent_state[e*SB_STATE_W+:SB_STATE_W] == SB_OWNREQ);
      assign own_oldest[e] = own_cand[e] && !(|(own_cand & older_q[e]));
    end
  endgenerate

  wire own_load = (|own_cand) && (!sb_own_valid || dc_sb_own_ready);
  assign own_sent = own_load ? own_oldest : {B{1'b0}};

  reg [LK_TID_W-1:0] own_thread_sel;
  reg [LW-1:0] own_line_sel;

  always @(*) begin
    own_thread_sel = {LK_TID_W{1'b0}};
    own_line_sel   = {LW{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (own_oldest[i]) begin
        own_thread_sel = own_thread_sel | ent_thread[i];
        own_line_sel   = own_line_sel | ent_line[i*LW+:LW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_own_valid <= 1'b0;
    end else begin
      if (dc_sb_own_ready) sb_own_valid <= 1'b0;
      if (own_load) sb_own_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (own_load) begin
      sb_own_thread <= own_thread_sel;
      sb_own_line   <= own_line_sel;
    end
  end

  // ATOMIC UNIT
  // One atomic runs at a time. It keeps its op fields here, because its entry is freed
  // at the write done while the completion may still wait for the line searches.
  reg [LK_TID_W-1:0] amo_thread_q;
  reg [LK_ROB_W-1:0] amo_rob_q;
  reg amo_aq_q;
  reg [LK_XLEN-1:0] amo_loaded_q;
  reg [LK_XLEN-1:0] amo_value_q;
  reg amo_result_q;
  wire amo_send;

  reg [LK_TID_W-1:0] pick_atomic_thread;
  reg pick_atomic;
  reg pick_atomic_aq;
  reg [LK_ROB_W-1:0] pick_atomic_rob;

  always @(*) begin
    pick_atomic = 1'b0;
    pick_atomic_thread = {LK_TID_W{1'b0}};
    pick_atomic_aq = 1'b0;
    pick_atomic_rob = {LK_ROB_W{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (pick[i] && ent_atomic[i]) begin
        pick_atomic = 1'b1;
        pick_atomic_thread = pick_atomic_thread | ent_thread[i];
        pick_atomic_aq = pick_atomic_aq | ent_aq[i];
        pick_atomic_rob = pick_atomic_rob | ent_rob[i*LK_ROB_W+:LK_ROB_W];
      end
    end
  end

  // The loaded doubleword is taken from the lock answer by the entry's access mask.
  wire [LK_BANKS-1:0] amo_banks = ent_banks[amo_entry_q*LK_BANKS+:LK_BANKS];
  reg  [ LK_XLEN-1:0] amo_rsp_word;

  always @(*) begin
    amo_rsp_word = {LK_XLEN{1'b0}};
    for (i = 0; i < LK_BANKS; i = i + 1) begin
      if (amo_banks[i]) amo_rsp_word = amo_rsp_word | dc_sb_lock_rsp_data[i*LK_XLEN+:LK_XLEN];
    end
  end

  wire amo_grant = amo_busy_q && rsp_we[amo_entry_q] && (dc_sb_lock_rsp_status == SB_RSP_GRANT);

  // AMOEXEC
  wire [DATA_W-1:0] amo_line = ent_data[amo_entry_q*DATA_W+:DATA_W];
  wire [LK_LINE_BYTES-1:0] amo_mask = ent_mask[amo_entry_q*LK_LINE_BYTES+:LK_LINE_BYTES];
  wire [LK_KIND_W-1:0] amo_kind = ent_kind[amo_entry_q*LK_KIND_W+:LK_KIND_W];
  wire [LW-1:0] amo_line_addr = ent_line[amo_entry_q*LW+:LW];
  wire amo_exec = amo_busy_q && ent_valid[amo_entry_q] &&
      (ent_state[amo_entry_q*SB_STATE_W+:SB_STATE_W] == SB_AMOEXEC);
  reg [LK_XLEN-1:0] amo_operand;
  reg amo_upper;

  always @(*) begin
    amo_operand = {LK_XLEN{1'b0}};
    amo_upper   = 1'b0;
    for (i = 0; i < LK_BANKS; i = i + 1) begin
      if (amo_banks[i]) begin
        amo_operand = amo_operand | amo_line[i*LK_XLEN+:LK_XLEN];
        amo_upper   = amo_upper | amo_mask[i*8+4];
      end
    end
  end

  wire [LK_XLEN-1:0] amo_stored;
  wire [LK_XLEN-1:0] amo_old_value;

  lk_sb_amo #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_amo (
      .op     (ent_amo_op[amo_entry_q*LK_AMO_OP_W+:LK_AMO_OP_W]),
      .size   (ent_size[amo_entry_q*LK_SIZE_W+:LK_SIZE_W]),
      .upper  (amo_upper),
      .loaded (amo_loaded_q),
      .operand(amo_operand),
      .stored (amo_stored),
      .value  (amo_old_value)
  );

  wire [LK_THREADS-1:0] resv_valid;
  wire [LK_THREADS*LW-1:0] resv_line;
  wire amo_sc_success = resv_valid[amo_thread_q] &&
      (resv_line[amo_thread_q*LW+:LW] == amo_line_addr);
  wire amo_is_lr = (amo_kind == LK_KIND_LR);
  wire amo_is_sc = (amo_kind == LK_KIND_SC);
  wire amo_is_amo = (amo_kind == LK_KIND_AMO);
  reg [DATA_W-1:0] amo_line_stored;

  always @(*) begin
    amo_line_stored = amo_line;
    for (i = 0; i < LK_BANKS; i = i + 1) begin
      if (amo_banks[i] && amo_is_amo) amo_line_stored[i*LK_XLEN+:LK_XLEN] = amo_stored;
    end
  end

  assign amo_write = amo_is_amo || (amo_is_sc && amo_sc_success);
  assign amo_data  = amo_line_stored;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_amo_we
      assign amo_we[e] = amo_exec && (amo_entry_q == e);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_busy_q <= 1'b0;
      amo_result_q <= 1'b0;
      amo_entry_q <= {BW{1'b0}};
      amo_thread_q <= {LK_TID_W{1'b0}};
      amo_aq_q <= 1'b0;
    end else begin
      if (pick_atomic) begin
        amo_busy_q <= 1'b1;
        amo_entry_q <= pick_index;
        amo_thread_q <= pick_atomic_thread;
        amo_aq_q <= pick_atomic_aq;
      end
      if (amo_busy_q && done[amo_entry_q]) amo_result_q <= 1'b1;
      if (amo_send) begin
        amo_busy_q   <= 1'b0;
        amo_result_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_atomic) amo_rob_q <= pick_atomic_rob;
    if (amo_grant) amo_loaded_q <= amo_rsp_word;
    if (amo_exec) begin
      if (amo_is_sc) amo_value_q <= {{(LK_XLEN - 1) {1'b0}}, !amo_sc_success};
      else amo_value_q <= amo_old_value;
    end
  end

  // RESERVATIONS AND HOLDS
  wire [LK_THREADS-1:0] hold_valid;
  wire [LK_THREADS*LW-1:0] hold_line;
  wire [LK_THREADS-1:0] yield_set;
  wire amo_yielded = (yield_valid_q[0] && yield_line_q[0+:LW] == amo_line_addr) ||
      (yield_valid_q[1] && yield_line_q[LW+:LW] == amo_line_addr);
  wire done_write;
  wire [LK_TID_W-1:0] done_thread;
  wire [LW-1:0] done_line;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_resv
      lk_sb_resv #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_resv (
          .clk              (clk),
          .rst_n            (rst_n),
          .lr_exec          (amo_exec && amo_is_lr && amo_thread_q == e),
          .sc_exec          (amo_exec && amo_is_sc && amo_thread_q == e),
          .exec_line        (amo_line_addr),
          .other_write_valid(done_write && done_thread != e),
          .other_write_line (done_line),
          .lev_valid        (dc_sb_lev_valid),
          .lev_line         (dc_sb_lev_line),
          .lev_inv          (dc_sb_lev_inv),
          .other_hold_valid (hold_valid[1-e]),
          .other_hold_line  (hold_line[(1-e)*LW+:LW]),
          .hold_snoop       (dc_sb_hold_snoop[e]),
          .yield_hit        (amo_yielded),
          .resv_valid       (resv_valid[e]),
          .resv_line        (resv_line[e*LW+:LW]),
          .hold_valid       (hold_valid[e]),
          .hold_line        (hold_line[e*LW+:LW]),
          .yield_set        (yield_set[e])
      );
    end
  endgenerate

  assign sb_dc_hold_valid = hold_valid;
  assign sb_dc_hold_line  = hold_line;

  // YIELDS
  // A yield ends with the line event of its line, which every answered snoop reports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_valid_q <= {LK_THREADS{1'b0}};
      yield_line_q  <= {LK_THREADS * LW{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        if (yield_set[i]) begin
          yield_valid_q[i] <= 1'b1;
          yield_line_q[i*LW+:LW] <= hold_line[i*LW+:LW];
        end else if (dc_sb_lev_valid && dc_sb_lev_line == yield_line_q[i*LW+:LW]) begin
          yield_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // WRITE REQUEST
  wire [B-1:0] wr_cand;
  wire [B-1:0] wr_oldest;
  wire [B-1:0] wr_wait;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_wr
      assign wr_cand[e]   = ent_valid[e] && (ent_state[e*SB_STATE_W+:SB_STATE_W] == SB_WRREADY);
      assign wr_wait[e]   = ent_valid[e] && (ent_state[e*SB_STATE_W+:SB_STATE_W] == SB_WRWAIT);
      assign wr_oldest[e] = wr_cand[e] && !(|(wr_cand & older_q[e]));
    end
  endgenerate

  reg [1:0] writes_out;

  always @(*) begin
    writes_out = 2'd0;
    for (i = 0; i < B; i = i + 1) begin
      if (wr_wait[i] && writes_out != MAX_WRITES) writes_out = writes_out + 1'b1;
    end
  end

  wire wr_load = (|wr_cand) && (!sb_dc_wr_valid || dc_sb_wr_ready) &&
      (writes_out < MAX_WRITES) && dis_sb_ready;
  assign wr_sent = wr_load ? wr_oldest : {B{1'b0}};

  reg [BW-1:0] wr_index;
  reg [LK_TID_W-1:0] wr_thread_sel;
  reg [LW-1:0] wr_line_sel;
  reg [LK_BANKS-1:0] wr_banks_sel;
  reg [LK_LINE_BYTES-1:0] wr_mask_sel;
  reg [DATA_W-1:0] wr_data_sel;

  always @(*) begin
    wr_index = {BW{1'b0}};
    wr_thread_sel = {LK_TID_W{1'b0}};
    wr_line_sel = {LW{1'b0}};
    wr_banks_sel = {LK_BANKS{1'b0}};
    wr_mask_sel = {LK_LINE_BYTES{1'b0}};
    wr_data_sel = {DATA_W{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (wr_oldest[i]) begin
        wr_index = wr_index | i[BW-1:0];
        wr_thread_sel = wr_thread_sel | ent_thread[i];
        wr_line_sel = wr_line_sel | ent_line[i*LW+:LW];
        wr_data_sel = wr_data_sel | ent_data[i*DATA_W+:DATA_W];
        if (!ent_no_write[i]) begin
          wr_banks_sel = wr_banks_sel | ent_banks[i*LK_BANKS+:LK_BANKS];
          wr_mask_sel  = wr_mask_sel | ent_mask[i*LK_LINE_BYTES+:LK_LINE_BYTES];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_dc_wr_valid <= 1'b0;
    end else begin
      if (dc_sb_wr_ready) sb_dc_wr_valid <= 1'b0;
      if (wr_load) sb_dc_wr_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_load) begin
      sb_dc_wr_entry  <= wr_index;
      sb_dc_wr_thread <= wr_thread_sel;
      sb_dc_wr_line   <= wr_line_sel;
      sb_dc_wr_banks  <= wr_banks_sel;
      sb_dc_wr_mask   <= wr_mask_sel;
      sb_dc_wr_data   <= wr_data_sel;
    end
  end

  // WRITE DONE AND EVENTS
  generate
    for (e = 0; e < B; e = e + 1) begin : g_done
      assign done[e] = dc_sb_wr_done_valid && (dc_sb_wr_done_entry == e);
    end
  endgenerate

  assign done_thread = ent_thread[dc_sb_wr_done_entry];
  assign done_line   = ent_line[dc_sb_wr_done_entry*LW+:LW];
  assign done_write  = dc_sb_wr_done_valid && !ent_no_write[dc_sb_wr_done_entry];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_drain_valid <= 1'b0;
      sb_lev_valid   <= 1'b0;
    end else begin
      sb_drain_valid <= dc_sb_wr_done_valid;
      sb_lev_valid   <= done_write;
    end
  end

  always @(posedge clk) begin
    if (dc_sb_wr_done_valid) begin
      sb_drain_thread <= done_thread;
      sb_drain_rob <= ent_rob[dc_sb_wr_done_entry*LK_ROB_W+:LK_ROB_W];
      sb_lev_thread <= done_thread;
      sb_lev_line <= done_line;
    end
  end

  // ORDERED COMPLETION
  // An atomic result goes first. Fences of the two threads alternate.
  reg ord_rr_q;
  reg ord_ordering_q;
  wire [LK_THREADS-1:0] fence_ready;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_fence
      wire [B-1:0] in_thread = (e == 0) ? ~ent_thread : ent_thread;
      assign fence_ready[e] = fence_pending_q[e] && !(|(ent_valid & in_thread)) &&
          !dis_probe_pending[e];
    end
  endgenerate

  assign amo_send = amo_result_q && !(amo_aq_q && dis_probe_pending[amo_thread_q]);
  wire fence_thread = (fence_ready[0] && fence_ready[1]) ? !ord_rr_q : fence_ready[1];
  wire fence_go = !amo_send && (|fence_ready);
  assign fence_send = fence_go ? (fence_thread ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
      ord_rr_q <= 1'b0;
      ord_ordering_q <= 1'b0;
    end else begin
      ord_valid <= amo_send || fence_go;
      ord_ordering_q <= amo_send ? amo_aq_q : fence_go;
      if (fence_go) ord_rr_q <= fence_thread;
    end
  end

  always @(posedge clk) begin
    if (amo_send) begin
      ord_thread <= amo_thread_q;
      ord_rob <= amo_rob_q;
      ord_data <= amo_value_q;
    end else if (fence_go) begin
      ord_thread <= fence_thread;
      ord_rob <= fence_rob_q[fence_thread];
      ord_data <= {LK_XLEN{1'b0}};
    end
  end

  // ORDER BUSY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_order_busy <= {LK_THREADS{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        sb_order_busy[i] <= fence_pending_q[i] ||
            (r1_valid && r1_ordering && r1_thread == i[LK_TID_W-1:0]) ||
            (|(ent_valid & ent_atomic & ent_aq & ((i == 0) ? ~ent_thread : ent_thread))) ||
            (amo_busy_q && amo_aq_q && amo_thread_q == i[LK_TID_W-1:0]) ||
            (ord_valid && ord_ordering_q && ord_thread == i[LK_TID_W-1:0]);
      end
    end
  end

  // RELEASE READY
  // The ready for the next cycle leaves room for the store being applied now, for the
  // one taken now and for the next offer, whose thread is not known yet.
  reg [CNT_W-1:0] kept_count[0:LK_THREADS-1];
  reg [CNT_W-1:0] kept_free;

  always @(*) begin
    for (i = 0; i < LK_THREADS; i = i + 1) kept_count[i] = {CNT_W{1'b0}};
    kept_free = {CNT_W{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (ent_valid[i] && !done[i]) kept_count[ent_thread[i]] = kept_count[ent_thread[i]] + 1'b1;
      else kept_free = kept_free + 1'b1;
    end
  end

  wire [1:0] r1_need = {1'b0, need_a} + {1'b0, need_b};
  wire in_split = (sq_rel_mask1 != {LK_WORD_BYTES{1'b0}}) &&
      (sq_rel_word1[WORD_W-1:3] != sq_rel_word0[WORD_W-1:3]);
  wire [1:0] in_need = (release_fire && sq_rel_kind != LK_KIND_FENCE) ?
      (in_split ? 2'd2 : 2'd1) : 2'd0;
  wire [CNT_W-1:0] free_after = kept_free - {{(CNT_W - 2) {1'b0}}, r1_need} -
      {{(CNT_W - 2) {1'b0}}, in_need};
  reg [CNT_W-1:0] count_after[0:LK_THREADS-1];
  reg ready_d;

  always @(*) begin
    ready_d = (kept_free >= REL_FREE_ROOM + {{(CNT_W - 2) {1'b0}}, r1_need} +
        {{(CNT_W - 2) {1'b0}}, in_need}) && (free_after >= REL_FREE_ROOM);
    for (i = 0; i < LK_THREADS; i = i + 1) begin
      count_after[i] = kept_count[i] +
          ((r1_thread == i[LK_TID_W-1:0]) ? {{(CNT_W - 2) {1'b0}}, r1_need} : {CNT_W{1'b0}}) +
          ((sq_rel_thread == i[LK_TID_W-1:0]) ? {{(CNT_W - 2) {1'b0}}, in_need} : {CNT_W{1'b0}});
      if (count_after[i] > REL_THREAD_ROOM) ready_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sq_rel_ready <= 1'b0;
    else sq_rel_ready <= ready_d;
  end

  // FORWARDING VIEW
  assign sb_fwd_valid = ent_valid;
  assign sb_fwd_thread = ent_thread;
  assign sb_fwd_line = ent_line;
  assign sb_fwd_mask = ent_mask;
  assign sb_fwd_data = ent_data;
  assign sb_fwd_atomic = ent_atomic;
  assign sb_fwd_rob = ent_rob;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_younger_view
      assign sb_fwd_younger[e*B+:B] = older_q[e];
    end
  endgenerate

endmodule

// Drain of the store buffer into the L1.
module lk_sb_drain #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    ent_valid,
    ent_thread,
    ent_rob,
    ent_line,
    ent_epoch,
    ent_state,
    ent_mask,
    ent_data,
    ent_no_write,
    ent_atomic,
    ent_lr,
    ent_sc,
    ent_banks,
    ent_partial,
    ent_idle,
    ent_inflight,
    older,
    same_line,
    r1_hit,
    amo_busy,
    amo_entry,
    yield_valid,
    yield_line,
    yield_set,

    pick,
    pick_index,
    reopen_ok,
    rsp_we,
    own_sent,
    wr_sent,
    done,
    done_write,
    done_thread,
    done_line,

    sb_dc_lock_valid,
    dc_sb_lock_ready,
    sb_dc_lock_entry,
    sb_dc_lock_thread,
    sb_dc_lock_sc,
    sb_dc_lock_line,
    sb_dc_lock_rd_banks,
    dc_sb_lock_rsp_valid,
    dc_sb_lock_rsp_entry,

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

    dc_sb_bank_busy,
    dis_sb_ready,
    sb_lev_valid,
    sb_lev_thread,
    sb_lev_line,
    sb_drain_valid,
    sb_drain_thread,
    sb_drain_rob
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SB_EPOCH_W = 2;
  localparam SB_STATE_W = 3;
  localparam [SB_STATE_W-1:0] SB_OWNREQ = 3'd2;
  localparam [SB_STATE_W-1:0] SB_WRREADY = 3'd5;

  localparam B = LK_SB_ENTRIES;
  localparam BW = LK_SB_IDX_W;
  localparam LW = LK_LINE_W;
  localparam DATA_W = 8 * LK_LINE_BYTES;
  localparam WRITES_W = 2;
  localparam [WRITES_W-1:0] MAX_WRITES = 3;

  input wire clk;
  input wire rst_n;

  // ENTRY STATE
  input wire [B-1:0] ent_valid;
  input wire [B-1:0] ent_thread;
  input wire [B*LK_ROB_W-1:0] ent_rob;
  input wire [B*LW-1:0] ent_line;
  input wire [B*SB_EPOCH_W-1:0] ent_epoch;
  input wire [B*SB_STATE_W-1:0] ent_state;
  input wire [B*LK_LINE_BYTES-1:0] ent_mask;
  input wire [B*DATA_W-1:0] ent_data;
  input wire [B-1:0] ent_no_write;
  input wire [B-1:0] ent_atomic;
  input wire [B-1:0] ent_lr;
  input wire [B-1:0] ent_sc;
  input wire [B*LK_BANKS-1:0] ent_banks;  // doublewords with any byte
  input wire [B*LK_BANKS-1:0] ent_partial;  // doublewords with some but not all bytes
  input wire [B-1:0] ent_idle;
  input wire [B-1:0] ent_inflight;
  input wire [B*B-1:0] older;  // row e marks the entries older than e
  input wire [B*B-1:0] same_line;
  input wire [B-1:0] r1_hit;  // lines the release register updates now
  input wire amo_busy;
  input wire [BW-1:0] amo_entry;
  input wire [LK_THREADS-1:0] yield_valid;
  input wire [LK_THREADS*LW-1:0] yield_line;
  input wire [LK_THREADS-1:0] yield_set;  // the yield register loads at this edge

  // ENTRY STROBES
  output wire [B-1:0] pick;
  output wire [BW-1:0] pick_index;
  output wire [B-1:0] reopen_ok;
  output wire [B-1:0] rsp_we;
  output wire [B-1:0] own_sent;
  output wire [B-1:0] wr_sent;
  output wire [B-1:0] done;
  output wire done_write;
  output wire [LK_TID_W-1:0] done_thread;
  output wire [LW-1:0] done_line;

  // LOCK REQUEST AND ANSWER
  output reg sb_dc_lock_valid;
  input wire dc_sb_lock_ready;
  output reg [BW-1:0] sb_dc_lock_entry;
  output reg [LK_TID_W-1:0] sb_dc_lock_thread;
  output reg sb_dc_lock_sc;
  output reg [LW-1:0] sb_dc_lock_line;
  output reg [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  input wire dc_sb_lock_rsp_valid;
  input wire [BW-1:0] dc_sb_lock_rsp_entry;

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
  input wire [LK_THREADS-1:0] dc_sb_own_ready;
  output reg [LK_TID_W-1:0] sb_own_thread;
  output reg [LW-1:0] sb_own_line;

  // HINTS AND EVENTS
  input wire [LK_BANKS-1:0] dc_sb_bank_busy;
  input wire dis_sb_ready;
  output reg sb_lev_valid;
  output reg [LK_TID_W-1:0] sb_lev_thread;
  output reg [LW-1:0] sb_lev_line;
  output reg sb_drain_valid;
  output reg [LK_TID_W-1:0] sb_drain_thread;
  output reg [LK_ROB_W-1:0] sb_drain_rob;

  integer i;
  integer t;
  genvar e;
  genvar f;
  genvar p;
  genvar y;

  // DRAIN CONDITIONS
  // Each condition is an AND-OR of one matrix row, so that no line compare sits in the select.
  // The conditions are evaluated for the next cycle, and the oldest eligible entry of each
  // thread is registered. Any other state change can only delay an entry, except a merge by
  // the next release, which is checked against the registered choice.
  reg [B-1:0] choice_q[0:LK_THREADS-1];
  wire [B-1:0] ready_base;
  wire [B-1:0] bank_free;
  wire [B-1:0] older_thread[0:B-1];
  wire [B-1:0] taken[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] choice_atomic;
  wire yield_new = |yield_set;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_choice_atomic
      assign choice_atomic[e] = |(choice_q[e] & ent_atomic);
    end

    for (e = 0; e < B; e = e + 1) begin : g_cond
      wire [B-1:0] same_thread = ent_thread[e] ? ent_thread : ~ent_thread;
      wire [B-1:0] other_epoch;
      for (f = 0; f < B; f = f + 1) begin : g_epoch
        assign other_epoch[f] = (ent_epoch[f*SB_EPOCH_W+:SB_EPOCH_W] !=
            ent_epoch[e*SB_EPOCH_W+:SB_EPOCH_W]);
      end
      assign older_thread[e] = older[e*B+:B] & ent_valid & same_thread;

      wire epoch_oldest = !(|(older_thread[e] & other_epoch));
      wire line_oldest = !(|(older_thread[e] & same_line[e*B+:B]));
      wire line_free = !(|(same_line[e*B+:B] & ent_inflight));
      wire yielded = (yield_valid[0] && yield_line[0+:LW] == ent_line[e*LW+:LW]) ||
          (yield_valid[1] && yield_line[LW+:LW] == ent_line[e*LW+:LW]);
      wire store_ok = !ent_atomic[e] && epoch_oldest && line_oldest;
      wire atomic_ok = ent_atomic[e] && !(|older_thread[e]) && (!amo_busy || amo_entry == e) &&
          !(ent_lr[e] && yielded);

      assign ready_base[e] = ent_idle[e] && line_free && (store_ok || atomic_ok);
      assign bank_free[e]  = !(|(ent_banks[e*LK_BANKS+:LK_BANKS] & dc_sb_bank_busy));

      // A pick of either thread's choice locks its line and starts its atomic.
      for (f = 0; f < LK_THREADS; f = f + 1) begin : g_taken
        assign taken[f][e] = choice_q[f][e] || (|(choice_q[f] & same_line[e*B+:B])) ||
            (ent_atomic[e] && choice_atomic[f]);
      end

      // A store that arrived while the line was being requested took a younger entry,
      // which stays the open one.
      wire [B-1:0] younger_line;
      for (f = 0; f < B; f = f + 1) begin : g_younger
        assign younger_line[f] = older[f*B+e] && same_line[e*B+f] && ent_valid[f] &&
            (ent_thread[f] == ent_thread[e]);
      end
      assign reopen_ok[e] = !(|younger_line) && !r1_hit[e];
    end
  endgenerate

  // CHOICE FOR EACH PICK OUTCOME
  // The next choice of each thread is made for each outcome of this cycle's pick (none, or
  // the choice of either thread) and for a new yield or none, and the late pick and yield only
  // select among them. This keeps the release line hits, the lock ready and the write done
  // that ends a hold off the oldest compare. A new yield may cover any LR.
  localparam OUTCOMES = LK_THREADS + 1;  // outcome 0 is no pick, outcome p+1 picks thread p
  localparam YIELDS = 2;
  localparam ALTS = OUTCOMES * YIELDS * LK_THREADS;

  wire [ALTS*B-1:0] alt_choice;
  wire [ALTS-1:0] alt_valid;
  reg [ALTS*BW-1:0] alt_index;

  generate
    for (p = 0; p < OUTCOMES; p = p + 1) begin : g_outcome
      wire [B-1:0] outcome_ready;
      if (p == 0) begin : g_none
        assign outcome_ready = ready_base;
      end else begin : g_pick
        assign outcome_ready = ready_base & ~taken[p-1];
      end

      for (y = 0; y < YIELDS; y = y + 1) begin : g_yield
        wire [B-1:0] yield_ready = (y == 0) ? outcome_ready : outcome_ready & ~ent_lr;
        for (e = 0; e < LK_THREADS; e = e + 1) begin : g_thread
          localparam ALT = (p * YIELDS + y) * LK_THREADS + e;
          wire [B-1:0] in_thread = (e == 0) ? ~ent_thread : ent_thread;
          wire [B-1:0] thread_ready = yield_ready & in_thread;
          wire [B-1:0] thread_pref = thread_ready & bank_free;
          wire [B-1:0] pool = (|thread_pref) ? thread_pref : thread_ready;
          for (f = 0; f < B; f = f + 1) begin : g_oldest
            assign alt_choice[ALT*B+f] = pool[f] && !(|(pool & older[f*B+:B]));
          end
          assign alt_valid[ALT] = |thread_ready;
        end
      end
    end
  endgenerate

  always @(*) begin
    alt_index = {ALTS * BW{1'b0}};
    for (t = 0; t < ALTS; t = t + 1) begin
      for (i = 0; i < B; i = i + 1) begin
        if (alt_choice[t*B+i]) alt_index[t*BW+:BW] = alt_index[t*BW+:BW] | i[BW-1:0];
      end
    end
  end

  // DRAIN SELECT
  // Within a thread the oldest eligible entry whose banks were free by the last bank hint is
  // chosen, else the oldest eligible entry. A choice whose line the release updates in this
  // cycle gives the turn to the other thread.
  reg pick_rr_q;
  reg [BW-1:0] choice_index_q[0:LK_THREADS-1];
  reg [LK_THREADS-1:0] choice_valid_q;
  wire [LK_THREADS-1:0] pick_ok;

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_thread_pick
      assign pick_ok[e] = choice_valid_q[e] && !(|(choice_q[e] & r1_hit));
    end
  endgenerate

  wire pick_thread = (pick_ok[0] && pick_ok[1]) ? !pick_rr_q : pick_ok[1];
  wire lock_load = (|pick_ok) && (!sb_dc_lock_valid || dc_sb_lock_ready);
  wire [B-1:0] pick_choice = choice_q[pick_thread];

  // OUTCOME AND YIELD SELECT
  // The yield selects last, because the write done that ends a hold comes latest.
  localparam SELS = YIELDS * LK_THREADS;  // thread t with yield y is y*LK_THREADS+t

  wire [SELS*B-1:0] sel_choice;
  wire [SELS*BW-1:0] sel_index;
  wire [SELS-1:0] sel_valid;
  wire [B-1:0] choice_next[0:LK_THREADS-1];
  wire [BW-1:0] choice_index_next[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] choice_valid_next;

  generate
    for (p = 0; p < SELS; p = p + 1) begin : g_sel
      localparam NONE = p;
      localparam PICK_0 = SELS + p;
      localparam PICK_1 = 2 * SELS + p;
      assign sel_choice[p*B+:B] = !lock_load ? alt_choice[NONE*B+:B] :
          pick_thread ? alt_choice[PICK_1*B+:B] : alt_choice[PICK_0*B+:B];
      assign sel_index[p*BW+:BW] = !lock_load ? alt_index[NONE*BW+:BW] :
          pick_thread ? alt_index[PICK_1*BW+:BW] : alt_index[PICK_0*BW+:BW];
      assign sel_valid[p] = !lock_load ? alt_valid[NONE] :
          pick_thread ? alt_valid[PICK_1] : alt_valid[PICK_0];
    end

    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_next
      localparam KEEP = e;
      localparam YIELD = LK_THREADS + e;
      assign choice_next[e] = yield_new ? sel_choice[YIELD*B+:B] : sel_choice[KEEP*B+:B];
      assign choice_index_next[e] = yield_new ? sel_index[YIELD*BW+:BW] : sel_index[KEEP*BW+:BW];
      assign choice_valid_next[e] = yield_new ? sel_valid[YIELD] : sel_valid[KEEP];
    end
  endgenerate

  assign pick = lock_load ? pick_choice : {B{1'b0}};
  assign pick_index = choice_index_q[pick_thread];

  reg [LW-1:0] pick_line;
  reg [LK_BANKS-1:0] pick_rd_banks;

  always @(*) begin
    pick_line = {LW{1'b0}};
    pick_rd_banks = {LK_BANKS{1'b0}};
    for (i = 0; i < B; i = i + 1) begin
      if (pick_choice[i]) begin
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
      choice_valid_q <= {LK_THREADS{1'b0}};
      for (t = 0; t < LK_THREADS; t = t + 1) begin
        choice_q[t] <= {B{1'b0}};
        choice_index_q[t] <= {BW{1'b0}};
      end
    end else begin
      if (dc_sb_lock_ready) sb_dc_lock_valid <= 1'b0;
      if (lock_load) begin
        sb_dc_lock_valid <= 1'b1;
        pick_rr_q <= pick_thread;
      end
      choice_valid_q <= choice_valid_next;
      for (t = 0; t < LK_THREADS; t = t + 1) begin
        choice_q[t] <= choice_next[t];
        choice_index_q[t] <= choice_index_next[t];
      end
    end
  end

  always @(posedge clk) begin
    if (lock_load) begin
      sb_dc_lock_entry <= pick_index;
      sb_dc_lock_thread <= pick_thread;
      sb_dc_lock_sc <= |(pick_choice & ent_sc);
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

  // OWNERSHIP REQUESTS
  // Each thread keeps one pending request from its oldest OWNREQ entry. The output register
  // shows it for one cycle while its thread's ready is high, the threads in turn, so that a
  // thread whose ready is low never holds back the other. A request not taken is shown again.
  wire [B-1:0] own_cand;
  wire [B-1:0] own_oldest[0:LK_THREADS-1];
  wire [LK_THREADS-1:0] own_any;
  wire [LK_THREADS-1:0] own_load;
  wire [LK_THREADS-1:0] own_slot;
  wire [LK_THREADS-1:0] pend_take;
  wire [LK_THREADS-1:0] pend_ok;
  reg [LK_THREADS-1:0] pend_valid_q;
  reg [LW-1:0] pend_line_q[0:LK_THREADS-1];
  reg own_rr_q;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_own
      assign own_cand[e] = ent_valid[e] && (ent_state[e*SB_STATE_W+:SB_STATE_W] == SB_OWNREQ);
    end

    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_own_thread
      wire [B-1:0] in_thread = (e == 0) ? ~ent_thread : ent_thread;
      wire [B-1:0] thread_cand = own_cand & in_thread;
      for (f = 0; f < B; f = f + 1) begin : g_oldest
        assign own_oldest[e][f] = thread_cand[f] && !(|(thread_cand & older[f*B+:B]));
      end
      assign own_any[e] = |thread_cand;
      assign pend_take[e] = sb_own_valid && (sb_own_thread == e) && dc_sb_own_ready[e];
      assign own_slot[e] = !pend_valid_q[e] || pend_take[e];
      assign own_load[e] = own_any[e] && own_slot[e];

      // The ready of the thread just shown falls after the L1 takes it.
      assign pend_ok[e] = pend_valid_q[e] && dc_sb_own_ready[e] &&
          !(sb_own_valid && (sb_own_thread == e));
    end
  endgenerate

  assign own_sent = (own_slot[0] ? own_oldest[0] : {B{1'b0}}) |
      (own_slot[1] ? own_oldest[1] : {B{1'b0}});

  reg [LW-1:0] own_line_sel[0:LK_THREADS-1];

  always @(*) begin
    for (t = 0; t < LK_THREADS; t = t + 1) begin
      own_line_sel[t] = {LW{1'b0}};
      for (i = 0; i < B; i = i + 1) begin
        if (own_oldest[t][i]) own_line_sel[t] = own_line_sel[t] | ent_line[i*LW+:LW];
      end
    end
  end

  wire out_load = |pend_ok;
  wire out_thread = (pend_ok[0] && pend_ok[1]) ? !own_rr_q : pend_ok[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {LK_THREADS{1'b0}};
      sb_own_valid <= 1'b0;
      own_rr_q <= 1'b0;
    end else begin
      for (t = 0; t < LK_THREADS; t = t + 1) begin
        if (pend_take[t]) pend_valid_q[t] <= 1'b0;
        if (own_load[t]) pend_valid_q[t] <= 1'b1;
      end
      sb_own_valid <= out_load;
      if (out_load) own_rr_q <= out_thread;
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < LK_THREADS; t = t + 1) begin
      if (own_load[t]) pend_line_q[t] <= own_line_sel[t];
    end
    if (out_load) begin
      sb_own_thread <= out_thread;
      sb_own_line   <= pend_line_q[out_thread];
    end
  end

  // WRITE REQUEST
  // A write takes three cycles from its request register to its done, so three in flight
  // keep one write per cycle. A counter of the WRWAIT entries replaces a count over the
  // entries, and this cycle's write done no longer counts.
  wire [B-1:0] wr_cand;
  wire [B-1:0] wr_oldest;
  reg [WRITES_W-1:0] writes_q;

  generate
    for (e = 0; e < B; e = e + 1) begin : g_wr
      assign wr_cand[e]   = ent_valid[e] && (ent_state[e*SB_STATE_W+:SB_STATE_W] == SB_WRREADY) &&
          !r1_hit[e];
      assign wr_oldest[e] = wr_cand[e] && !(|(wr_cand & older[e*B+:B]));
    end
  endgenerate

  wire wr_room = (!sb_dc_wr_valid || dc_sb_wr_ready) &&
      ((writes_q != MAX_WRITES) || dc_sb_wr_done_valid) && dis_sb_ready;
  wire wr_load = (|wr_cand) && wr_room;
  assign wr_sent = wr_room ? wr_oldest : {B{1'b0}};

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
      writes_q <= {WRITES_W{1'b0}};
    end else begin
      if (dc_sb_wr_ready) sb_dc_wr_valid <= 1'b0;
      if (wr_load) sb_dc_wr_valid <= 1'b1;
      writes_q <= writes_q + {{(WRITES_W - 1) {1'b0}}, wr_load} -
          {{(WRITES_W - 1) {1'b0}}, dc_sb_wr_done_valid};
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

endmodule

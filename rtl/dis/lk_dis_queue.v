// Probe queue of the line events.
module lk_dis_queue #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv,
    dc_sbw_valid,
    dc_sbw_thread,
    dc_sbw_line,
    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_banks,
    sb_lev_valid,
    sb_lev_thread,
    sb_lev_line,
    dis_lev_ready,
    dis_sb_ready,

    lsnap_valid,
    lsnap_thread,

    probe_valid,
    probe_thread,
    probe_idx,
    probe_hit,

    lcam_valid,
    lcam_hot,
    lcam_line,
    search_thread,
    result_valid,
    result_slot,
    result_thread,
    line_done,

    agu_flt_valid_s3,
    agu_flt_thread_s3,
    agu_flt_line_s3,
    dis_probe_replay_s3,
    dis_probe_slot_s3,

    dis_probe_busy,
    dis_probe_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam LW = LK_LINE_W;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam ARRIVALS = 3;  // invalidation for thread 0 and 1, sibling write
  localparam NEED_W = 4;
  localparam PEND_W = 2;  // the store buffer keeps at most two writes outstanding
  localparam [NEED_W-1:0] ROOM = Q;
  localparam [NEED_W-1:0] INV_ENTRIES = T;

  input wire clk;
  input wire rst_n;

  input wire dc_sb_lev_valid;
  input wire [LW-1:0] dc_sb_lev_line;
  input wire dc_sb_lev_inv;
  input wire dc_sbw_valid;
  input wire [LK_TID_W-1:0] dc_sbw_thread;
  input wire [LW-1:0] dc_sbw_line;
  input wire sb_dc_wr_valid;
  input wire dc_sb_wr_ready;
  input wire [LK_BANKS-1:0] sb_dc_wr_banks;
  input wire sb_lev_valid;
  input wire [LK_TID_W-1:0] sb_lev_thread;
  input wire [LW-1:0] sb_lev_line;
  output wire dis_lev_ready;
  output wire dis_sb_ready;

  output reg [Q-1:0] lsnap_valid;
  output reg [Q*LK_TID_W-1:0] lsnap_thread;

  output wire probe_valid;
  output reg [LK_TID_W-1:0] probe_thread;
  output reg [HALF_IDX_W-1:0] probe_idx;
  input wire probe_hit;

  output wire lcam_valid;
  output wire [Q-1:0] lcam_hot;
  output wire [LW-1:0] lcam_line;
  output wire [LK_TID_W-1:0] search_thread;
  output reg result_valid;
  output reg [SLOT_W-1:0] result_slot;
  output reg [LK_TID_W-1:0] result_thread;
  input wire [Q-1:0] line_done;

  input wire [P-1:0] agu_flt_valid_s3;
  input wire [P*LK_TID_W-1:0] agu_flt_thread_s3;
  input wire [P*LW-1:0] agu_flt_line_s3;
  output reg [P-1:0] dis_probe_replay_s3;
  output reg [P*SLOT_W-1:0] dis_probe_slot_s3;

  output reg [T*Q-1:0] dis_probe_busy;  // thread 0 slots, then thread 1 slots
  output reg [Q-1:0] dis_probe_done;

  integer slot;
  integer other;
  integer arrival;
  integer pipe;

  // ENTRIES
  reg [Q-1:0] valid_q;
  reg [Q-1:0] waiting_q;  // not yet probed
  reg [Q-1:0] writing_q;  // store buffer write not yet complete
  reg [Q-1:0] searched_q;  // search over, held for the write
  reg [LK_TID_W-1:0] thread_q[0:Q-1];
  reg [LW-1:0] line_q[0:Q-1];
  reg [HALF_IDX_W-1:0] idx_q[0:Q-1];
  reg [Q*Q-1:0] older_q;  // bit i*Q+j: entry i is older than entry j

  // EVENT HASHES
  wire [FIW-1:0] lev_index_a;
  wire [FIW-1:0] lev_index_b;
  wire [FIW-1:0] sbw_index_a;
  wire [FIW-1:0] sbw_index_b;

  lk_h3_hash #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_lev_hash (
      .line_addr(dc_sb_lev_line),
      .index_a  (lev_index_a),
      .index_b  (lev_index_b)
  );

  lk_h3_hash #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sbw_hash (
      .line_addr(dc_sbw_line),
      .index_a  (sbw_index_a),
      .index_b  (sbw_index_b)
  );

  // ARRIVALS
  // An invalidation or eviction searches both threads, a store buffer write
  // only the thread that did not write.
  reg [ARRIVALS-1:0] arr_valid;
  reg [LK_TID_W-1:0] arr_thread[0:ARRIVALS-1];
  reg [LW-1:0] arr_line[0:ARRIVALS-1];
  reg [HALF_IDX_W-1:0] arr_idx[0:ARRIVALS-1];

  always @(*) begin
    for (arrival = 0; arrival < T; arrival = arrival + 1) begin
      arr_valid[arrival]  = dc_sb_lev_valid && dc_sb_lev_inv;
      arr_thread[arrival] = arrival[LK_TID_W-1:0];
      arr_line[arrival]   = dc_sb_lev_line;
      arr_idx[arrival]    = {lev_index_b, lev_index_a};
    end
    arr_valid[T]  = dc_sbw_valid;
    arr_thread[T] = ~dc_sbw_thread;
    arr_line[T]   = dc_sbw_line;
    arr_idx[T]    = {sbw_index_b, sbw_index_a};
  end

  // SLOT ASSIGNMENT
  // Arrivals take the lowest free slots in arrival order. A slot freed in this
  // cycle is taken from the next one.
  reg [Q-1:0] taken;
  reg [Q-1:0] arr_hot[0:ARRIVALS-1];
  reg [Q-1:0] arr_before[0:ARRIVALS-1];  // entries older than the arrival
  reg [Q-1:0] write_hot;

  always @(*) begin
    taken = valid_q;
    write_hot = {Q{1'b0}};
    for (arrival = 0; arrival < ARRIVALS; arrival = arrival + 1) begin
      arr_before[arrival] = taken;
      arr_hot[arrival] = {Q{1'b0}};
      if (arr_valid[arrival]) arr_hot[arrival] = ~taken & (taken + 1'b1);
      taken = taken | arr_hot[arrival];
      write_hot = write_hot | arr_hot[arrival];
    end
  end

  // SNAPSHOTS
  always @(*) begin
    lsnap_valid  = write_hot;
    lsnap_thread = {Q * LK_TID_W{1'b0}};
    for (arrival = 0; arrival < ARRIVALS; arrival = arrival + 1)
    for (slot = 0; slot < Q; slot = slot + 1)
    if (arr_hot[arrival][slot]) lsnap_thread[slot*LK_TID_W+:LK_TID_W] = arr_thread[arrival];
  end

  // PROBE PICK
  // The oldest entry not yet probed reads its thread's filter.
  reg [Q-1:0] probe_hot;
  reg [SLOT_W-1:0] probe_slot;
  reg [LW-1:0] probe_line;

  always @(*) begin
    probe_hot = {Q{1'b0}};
    probe_slot = {SLOT_W{1'b0}};
    probe_thread = {LK_TID_W{1'b0}};
    probe_idx = {HALF_IDX_W{1'b0}};
    probe_line = {LW{1'b0}};
    for (slot = 0; slot < Q; slot = slot + 1) begin
      probe_hot[slot] = valid_q[slot] && waiting_q[slot];
      for (other = 0; other < Q; other = other + 1)
      if (valid_q[other] && waiting_q[other] && older_q[other*Q+slot]) probe_hot[slot] = 1'b0;
    end
    for (slot = 0; slot < Q; slot = slot + 1) begin
      if (probe_hot[slot]) begin
        probe_slot   = probe_slot | slot[SLOT_W-1:0];
        probe_thread = probe_thread | thread_q[slot];
        probe_idx    = probe_idx | idx_q[slot];
        probe_line   = probe_line | line_q[slot];
      end
    end
  end

  assign probe_valid = |probe_hot;

  // SEARCH STAGE
  // Registered copies of the slot, line and thread. An entry keeps its fields
  // while it waits, so the copies cannot go stale.
  reg search_valid_q;
  reg search_hit_q;
  reg [SLOT_W-1:0] search_slot_q;
  reg [Q-1:0] search_hot_q;
  reg [LK_TID_W-1:0] search_thread_q;
  reg [LW-1:0] search_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q  <= 1'b0;
      search_hit_q    <= 1'b0;
      search_slot_q   <= {SLOT_W{1'b0}};
      search_hot_q    <= {Q{1'b0}};
      search_thread_q <= {LK_TID_W{1'b0}};
    end else begin
      search_valid_q  <= probe_valid;
      search_hit_q    <= probe_hit;
      search_slot_q   <= probe_slot;
      search_hot_q    <= probe_hot;
      search_thread_q <= probe_thread;
    end
  end

  always @(posedge clk) search_line_q <= probe_line;

  assign lcam_valid = search_valid_q && search_hit_q;
  assign lcam_hot = search_hot_q;
  assign lcam_line = search_line_q;
  assign search_thread = search_thread_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid  <= 1'b0;
      result_slot   <= {SLOT_W{1'b0}};
      result_thread <= {LK_TID_W{1'b0}};
    end else begin
      result_valid  <= lcam_valid;
      result_slot   <= search_slot_q;
      result_thread <= search_thread;
    end
  end

  // FINISH
  // A filter miss ends the search in the search stage. Searches that ran end
  // when the violation logic has reported or dropped their result.
  reg [Q-1:0] search_end;
  reg [Q-1:0] write_end;
  reg [Q-1:0] finish;

  always @(*) begin
    search_end = line_done;
    for (slot = 0; slot < Q; slot = slot + 1)
    if (search_valid_q && !search_hit_q && search_slot_q == slot[SLOT_W-1:0])
      search_end[slot] = 1'b1;
  end

  // A store buffer write entry stays until sb_lev reports the whole write.
  // Its search can end before the last bank is written, and a load of the
  // thread reading the line in between would see part of the write.
  always @(*) begin
    for (slot = 0; slot < Q; slot = slot + 1) begin
      write_end[slot] = sb_lev_valid && writing_q[slot] &&
          thread_q[slot] == ~sb_lev_thread && line_q[slot] == sb_lev_line;
      finish[slot] = valid_q[slot] && (search_end[slot] || searched_q[slot]) &&
          !(writing_q[slot] && !write_end[slot]);
    end
  end

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {Q{1'b0}};
      waiting_q <= {Q{1'b0}};
      writing_q <= {Q{1'b0}};
      searched_q <= {Q{1'b0}};
      older_q <= {Q * Q{1'b0}};
      dis_probe_done <= {Q{1'b0}};
    end else begin
      valid_q <= (valid_q & ~finish) | write_hot;
      waiting_q <= (waiting_q & ~probe_hot) | write_hot;
      writing_q <= (writing_q & ~write_end & ~write_hot) | arr_hot[T];
      searched_q <= (searched_q | (search_end & valid_q)) & ~finish & ~write_hot;
      dis_probe_done <= finish;
      for (arrival = 0; arrival < ARRIVALS; arrival = arrival + 1) begin
        for (slot = 0; slot < Q; slot = slot + 1) begin
          if (arr_hot[arrival][slot]) begin
            for (other = 0; other < Q; other = other + 1) begin
              older_q[slot*Q+other] <= 1'b0;
              older_q[other*Q+slot] <= arr_before[arrival][other];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (arrival = 0; arrival < ARRIVALS; arrival = arrival + 1) begin
      for (slot = 0; slot < Q; slot = slot + 1) begin
        if (arr_hot[arrival][slot]) begin
          thread_q[slot] <= arr_thread[arrival];
          line_q[slot]   <= arr_line[arrival];
          idx_q[slot]    <= arr_idx[arrival];
        end
      end
    end
  end

  // ROOM
  // Every write the store buffer may have sent and every invalidation the L1
  // may decide after a ready must find a free entry, so both are counted
  // before the readies are raised. A write is seen in the cycle after it was
  // sent, and its event comes at least two cycles later.
  reg running_q;
  reg wr_valid_q;
  reg wr_ready_q;
  reg [PEND_W-1:0] pend_q;
  reg [NEED_W-1:0] need;
  reg [PEND_W-1:0] pend_now;

  wire wr_seen = sb_dc_wr_valid && (!wr_valid_q || wr_ready_q) && (|sb_dc_wr_banks);

  always @(*) begin
    pend_now = pend_q + {{(PEND_W - 1) {1'b0}}, wr_seen} - {{(PEND_W - 1) {1'b0}}, dc_sbw_valid};
    need = {{(NEED_W - PEND_W) {1'b0}}, pend_now};
    for (slot = 0; slot < Q; slot = slot + 1) need = need + {{(NEED_W - 1) {1'b0}}, valid_q[slot]};
    for (arrival = 0; arrival < ARRIVALS; arrival = arrival + 1)
    need = need + {{(NEED_W - 1) {1'b0}}, arr_valid[arrival]};
  end

  assign dis_lev_ready = running_q && (need + INV_ENTRIES <= ROOM);
  assign dis_sb_ready = running_q &&
      (need + (dis_lev_ready ? INV_ENTRIES : {NEED_W{1'b0}}) + 1'b1 <= ROOM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      wr_valid_q <= 1'b0;
      wr_ready_q <= 1'b0;
      pend_q     <= {PEND_W{1'b0}};
    end else begin
      running_q  <= 1'b1;
      wr_valid_q <= sb_dc_wr_valid;
      wr_ready_q <= dc_sb_wr_ready;
      pend_q     <= pend_now;
    end
  end

  // PROBE REPLAY
  // A stage 3 load of the thread on a pending line replays until that entry
  // has ended, and wakes on the slot's done.
  reg [Q-1:0] line_match;

  always @(*) begin
    dis_probe_replay_s3 = {P{1'b0}};
    dis_probe_slot_s3 = {P * SLOT_W{1'b0}};
    line_match = {Q{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      for (slot = 0; slot < Q; slot = slot + 1)
      line_match[slot] = valid_q[slot] &&
          thread_q[slot] == agu_flt_thread_s3[pipe*LK_TID_W+:LK_TID_W] &&
          line_q[slot] == agu_flt_line_s3[pipe*LW+:LW];
      dis_probe_replay_s3[pipe] = agu_flt_valid_s3[pipe] && (|line_match);
      for (slot = Q - 1; slot >= 0; slot = slot - 1)
      if (line_match[slot]) dis_probe_slot_s3[pipe*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
    end
  end

  // PENDING SEARCHES
  // An event counts in its own cycle, because the store buffer decides a fence
  // completion in that cycle and could otherwise let a fenced load commit
  // before its search.
  always @(*) begin
    dis_probe_busy = {T * Q{1'b0}};
    for (slot = 0; slot < Q; slot = slot + 1) begin
      if (valid_q[slot]) dis_probe_busy[thread_q[slot]*Q+slot] = 1'b1;
      if (lsnap_valid[slot]) dis_probe_busy[lsnap_thread[slot*LK_TID_W+:LK_TID_W]*Q+slot] = 1'b1;
    end
  end

endmodule

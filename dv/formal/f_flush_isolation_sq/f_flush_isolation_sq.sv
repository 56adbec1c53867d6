module f_flush_isolation_sq #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,
    input logic flush_now,
    input logic flush_thread,
    input logic [1:0] kill_valid,
    input logic [1:0] alloc_ready,
    input logic [2:0] pick_index,
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [15:0] alloc_amo_op,
    input logic [3:0] alloc_aq,
    input logic [31:0] alloc_rob,
    input logic sta_s1_valid,
    input logic [2:0] sta_s1_sq,
    input logic [47:0] sta_s1_va,
    input logic [1:0] sta_s1_size,
    input logic sta_s2_valid,
    input logic [2:0] sta_s2_sq,
    input logic sta_s2_half,
    input logic sta_s2_miss,
    input logic sta_s2_fault,
    input logic [27:0] sta_s2_frame,
    input logic [1:0] walk_done,
    input logic sq_rei_ready,
    input logic std_valid,
    input logic std_thread,
    input logic [2:0] std_sq,
    input logic [63:0] std_data,
    input logic [3:0] cmt_valid,
    input logic [3:0] cmt_thread,
    input logic [31:0] cmt_rob,
    input logic [11:0] cmt_kind,
    input logic [1:0] sq_rel_ready,
    input logic [1:0] sq_rel_pair_ready,
    input logic [15:0] kill_rob,
    input logic [1:0] viol_kill,
    input logic [7:0] viol_rob,
    input logic sb_drain_valid,
    input logic sb_drain_thread,
    input logic [7:0] sb_drain_rob
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;
  localparam SLOTS = LK_SQ_CAP;
  localparam PTR_W = $clog2(SLOTS);

  // FLUSH UNDER TEST
  // Both copies see the same inputs, except that in one cycle the first copy also takes a kill
  // of the flushed thread. The other thread's state is compared in the next cycle.
  wire rst_n;
  wire flush;
  wire check_q;
  wire other_q;

  f_flush_once u_once (
      .*,
      .check(check_q),
      .other(other_q)
  );

  wire [1:0] kill_a = kill_valid | (flush ? 2'b01 << flush_thread : 2'b00);
  wire [1:0] kill_b = kill_valid & ~(flush ? 2'b01 << flush_thread : 2'b00);

  // ALLOCATION
  // The first valid store-kind lane takes an entry that the queue does not hold.
  logic [4*IW-1:0] alloc_sq;
  logic [3:0] alloc_sq_we;

  always_comb begin
    logic seen;
    seen = 1'b0;
    alloc_sq = '0;
    alloc_sq_we = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_valid[lane] && alloc_kind[lane*3+:3] != LK_KIND_LOAD && !seen) begin
        alloc_sq[lane*IW+:IW] = pick_index;
        alloc_sq_we[lane] = alloc_ready[alloc_thread[lane]];
        seen = 1'b1;
      end
    end
  end

  // COPIES
  // The first copy takes the flush, the second does not.
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    lk_sq #(
        .LQ_ENTRIES  (LQ_ENTRIES),
        .SQ_ENTRIES  (SQ_ENTRIES),
        .FLT_COUNTERS(FLT_COUNTERS)
    ) u (
        .clk                 (clk),
        .rst_n               (rst_n),
        .alloc_valid         (alloc_valid),
        .alloc_thread        (alloc_thread),
        .alloc_kind          (alloc_kind),
        .alloc_amo_op        (alloc_amo_op),
        .alloc_aq            (alloc_aq),
        .alloc_rob           (alloc_rob),
        .alloc_sq_we         (alloc_sq_we),
        .alloc_sq            (alloc_sq),
        .sta_s1_valid        (sta_s1_valid),
        .sta_s1_sq           (sta_s1_sq),
        .sta_s1_va           (sta_s1_va),
        .sta_s1_size         (sta_s1_size),
        .sta_s2_valid        (sta_s2_valid),
        .sta_s2_sq           (sta_s2_sq),
        .sta_s2_half         (sta_s2_half),
        .sta_s2_miss         (sta_s2_miss),
        .sta_s2_fault        (sta_s2_fault),
        .sta_s2_frame        (sta_s2_frame),
        .walk_done           (walk_done),
        .sq_rei_valid        (),
        .sq_rei_ready        (sq_rei_ready),
        .sq_rei_thread       (),
        .sq_rei_sq           (),
        .sq_rei_va           (),
        .sq_rei_size         (),
        .std_valid           (std_valid),
        .std_thread          (std_thread),
        .std_sq              (std_sq),
        .std_data            (std_data),
        .sq_std_ready        (),
        .sq_wake_std_valid   (),
        .sq_wake_std_thread  (),
        .sq_wake_std_rob     (),
        .cmt_valid           (cmt_valid),
        .cmt_thread          (cmt_thread),
        .cmt_rob             (cmt_rob),
        .cmt_kind            (cmt_kind),
        .sq_rel_valid        (),
        .sq_rel_ready        (sq_rel_ready),
        .sq_rel_pair_ready   (sq_rel_pair_ready),
        .sq_rel_thread       (),
        .sq_rel_kind         (),
        .sq_rel_amo_op       (),
        .sq_rel_aq           (),
        .sq_rel_rob          (),
        .sq_rel_size         (),
        .sq_rel_word0        (),
        .sq_rel_mask0        (),
        .sq_rel_word1        (),
        .sq_rel_mask1        (),
        .sq_rel_data         (),
        .kill_valid          (copy ? kill_b : kill_a),
        .kill_rob            (kill_rob[7:0]),
        .viol_kill           (viol_kill),
        .viol_rob            (viol_rob),
        .sq_free             (),
        .sb_drain_valid      (sb_drain_valid),
        .sb_drain_thread     (sb_drain_thread),
        .sb_drain_rob        (sb_drain_rob),
        .sq_wake_drain_valid (),
        .sq_wake_drain_thread(),
        .sq_wake_drain_rob   (),
        .sq_order_busy       (),
        .sq_fwd_valid        (),
        .sq_fwd_thread       (),
        .sq_fwd_kind         (),
        .sq_fwd_rob          (),
        .sq_fwd_committed    (),
        .sq_fwd_offv         (),
        .sq_fwd_word         (),
        .sq_fwd_lane         (),
        .sq_fwd_mask0        (),
        .sq_fwd_mask1        (),
        .sq_fwd_pav0         (),
        .sq_fwd_pav1         (),
        .sq_fwd_frame0       (),
        .sq_fwd_frame1       (),
        .sq_fwd_datav        (),
        .sq_fwd_data         (),
        .sq_fwd_younger      ()
    );
  end
  // RING STATE OF BOTH COPIES
  wire [PTR_W-1:0] ring_a_head_q[2];
  wire [PTR_W-1:0] ring_a_commit_q[2];
  wire [PTR_W-1:0] ring_a_tail_q[2];
  wire [LK_SQ_CNT_W-1:0] ring_a_count_q[2];
  wire [LK_SQ_CNT_W-1:0] ring_a_committed_count[2];
  wire [IW-1:0] ring_a_commit_index[2];
  wire [LK_SQ_CNT_W-1:0] ring_a_count[2];
  wire [N-1:0] ring_a_head_onehot[2];
  wire [IW-1:0] ring_a_slot[2][SLOTS];
  wire [PTR_W-1:0] ring_b_head_q[2];
  wire [PTR_W-1:0] ring_b_commit_q[2];
  wire [PTR_W-1:0] ring_b_tail_q[2];
  wire [LK_SQ_CNT_W-1:0] ring_b_count_q[2];
  wire [LK_SQ_CNT_W-1:0] ring_b_committed_count[2];
  wire [IW-1:0] ring_b_commit_index[2];
  wire [LK_SQ_CNT_W-1:0] ring_b_count[2];
  wire [N-1:0] ring_b_head_onehot[2];
  wire [IW-1:0] ring_b_slot[2][SLOTS];

  assign ring_a_head_q[0] = g_copy[0].u.g_ring[0].u_ring.head_q;
  assign ring_a_commit_q[0] = g_copy[0].u.g_ring[0].u_ring.commit_q;
  assign ring_a_tail_q[0] = g_copy[0].u.g_ring[0].u_ring.tail_q;
  assign ring_a_count_q[0] = g_copy[0].u.g_ring[0].u_ring.count_q;
  assign ring_a_committed_count[0] = g_copy[0].u.g_ring[0].u_ring.committed_count;
  assign ring_a_commit_index[0] = g_copy[0].u.g_ring[0].u_ring.commit_index;
  assign ring_a_count[0] = g_copy[0].u.g_ring[0].u_ring.count;
  assign ring_a_head_onehot[0] = g_copy[0].u.g_ring[0].u_ring.head_onehot;
  assign ring_a_head_q[1] = g_copy[0].u.g_ring[1].u_ring.head_q;
  assign ring_a_commit_q[1] = g_copy[0].u.g_ring[1].u_ring.commit_q;
  assign ring_a_tail_q[1] = g_copy[0].u.g_ring[1].u_ring.tail_q;
  assign ring_a_count_q[1] = g_copy[0].u.g_ring[1].u_ring.count_q;
  assign ring_a_committed_count[1] = g_copy[0].u.g_ring[1].u_ring.committed_count;
  assign ring_a_commit_index[1] = g_copy[0].u.g_ring[1].u_ring.commit_index;
  assign ring_a_count[1] = g_copy[0].u.g_ring[1].u_ring.count;
  assign ring_a_head_onehot[1] = g_copy[0].u.g_ring[1].u_ring.head_onehot;
  assign ring_b_head_q[0] = g_copy[1].u.g_ring[0].u_ring.head_q;
  assign ring_b_commit_q[0] = g_copy[1].u.g_ring[0].u_ring.commit_q;
  assign ring_b_tail_q[0] = g_copy[1].u.g_ring[0].u_ring.tail_q;
  assign ring_b_count_q[0] = g_copy[1].u.g_ring[0].u_ring.count_q;
  assign ring_b_committed_count[0] = g_copy[1].u.g_ring[0].u_ring.committed_count;
  assign ring_b_commit_index[0] = g_copy[1].u.g_ring[0].u_ring.commit_index;
  assign ring_b_count[0] = g_copy[1].u.g_ring[0].u_ring.count;
  assign ring_b_head_onehot[0] = g_copy[1].u.g_ring[0].u_ring.head_onehot;
  assign ring_b_head_q[1] = g_copy[1].u.g_ring[1].u_ring.head_q;
  assign ring_b_commit_q[1] = g_copy[1].u.g_ring[1].u_ring.commit_q;
  assign ring_b_tail_q[1] = g_copy[1].u.g_ring[1].u_ring.tail_q;
  assign ring_b_count_q[1] = g_copy[1].u.g_ring[1].u_ring.count_q;
  assign ring_b_committed_count[1] = g_copy[1].u.g_ring[1].u_ring.committed_count;
  assign ring_b_commit_index[1] = g_copy[1].u.g_ring[1].u_ring.commit_index;
  assign ring_b_count[1] = g_copy[1].u.g_ring[1].u_ring.count;
  assign ring_b_head_onehot[1] = g_copy[1].u.g_ring[1].u_ring.head_onehot;
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign ring_a_slot[0][slot] = g_copy[0].u.g_ring[0].u_ring.slot_q[slot];
    assign ring_a_slot[1][slot] = g_copy[0].u.g_ring[1].u_ring.slot_q[slot];
    assign ring_b_slot[0][slot] = g_copy[1].u.g_ring[0].u_ring.slot_q[slot];
    assign ring_b_slot[1][slot] = g_copy[1].u.g_ring[1].u_ring.slot_q[slot];
  end

  // INPUT RULES
  // One store-kind lane and one store-kind commit, picks of entries the queue does not hold,
  // no ring past its slots, commits of the thread's next uncommitted entry, address writes to
  // valid entries other than fences with S2 after S1, and store data of the entry's own
  // thread.
  logic [2:0] commit_stores;
  logic commit_thread;
  logic [N-1:0] held_a;
  logic [3:0] count_a[2];

  always_comb begin
    commit_stores = '0;
    commit_thread = 1'b0;
    for (int lane = 0; lane < 4; lane++)
    if (cmt_valid[lane] && cmt_kind[lane*3+:3] != LK_KIND_LOAD) begin
      commit_stores = commit_stores + 3'd1;
      commit_thread = cmt_thread[lane];
    end
    for (int entry = 0; entry < N; entry++)
    held_a[entry] = g_copy[0].u.valid[entry] || g_copy[0].u.sq_free[entry];
    count_a[0] = 4'(ring_a_count[0]);
    count_a[1] = 4'(ring_a_count[1]);
  end

  always_comb begin
    if (rst_n) begin
      assume (pick_index < N && (alloc_sq_we == '0 || !held_a[pick_index]));
      for (int t = 0; t < 2; t++)
      assume (count_a[t] + 4'(alloc_sq_we != '0 && g_copy[0].u.alloc_lane_thread == t[0]) <= SLOTS);
      assume (commit_stores <= 3'd1);
      if (commit_stores != 0) begin
        assume (ring_a_committed_count[commit_thread] < count_a[commit_thread]);
        assume (!g_copy[0].u.kill[ring_a_commit_index[commit_thread]]);
        assume (!g_copy[0].u.exc[ring_a_commit_index[commit_thread]]);
      end
      assume (!sta_s1_valid || (sta_s1_sq < N && g_copy[0].u.valid[sta_s1_sq] &&
                                g_copy[0].u.kind[sta_s1_sq] != LK_KIND_FENCE));
      assume (!sta_s2_valid || (sta_s2_sq < N && g_copy[0].u.valid[sta_s2_sq] && g_copy[0].u.offv[sta_s2_sq] &&
                                g_copy[0].u.kind[sta_s2_sq] != LK_KIND_FENCE));
      assume (!std_valid || (std_sq < N && (!g_copy[0].u.valid[std_sq] || g_copy[0].u.thread[std_sq] == std_thread)));
      assume ((sq_rel_pair_ready & ~sq_rel_ready) == 2'b00);
    end
  end

  // COPIES IN STEP
  // Both copies are one piece of hardware until the flush, so every register, reset or not,
  // starts with the same content in both. They take the same inputs up to the flush, and the
  // compare below holds through the flush cycle, which lets induction start from any such
  // cycle.
`define SAME(field) (g_copy[0].u.field == g_copy[1].u.field)
  logic [N-1:0] entry_alike;
  logic queue_alike;

  for (genvar entry = 0; entry < N; entry++) begin : g_alike
    always_comb
      entry_alike[entry] = `SAME(g_entry[entry].u_entry.valid) &&
          `SAME(g_entry[entry].u_entry.linger) && `SAME(g_entry[entry].u_entry.thread) &&
          `SAME(g_entry[entry].u_entry.kind) && `SAME(g_entry[entry].u_entry.amo_op) &&
          `SAME(g_entry[entry].u_entry.aq) &&
          `SAME(g_entry[entry].u_entry.rob) && `SAME(g_entry[entry].u_entry.committed) &&
          `SAME(g_entry[entry].u_entry.va) && `SAME(g_entry[entry].u_entry.size) &&
          `SAME(g_entry[entry].u_entry.mask0) && `SAME(g_entry[entry].u_entry.mask1_low) &&
          `SAME(g_entry[entry].u_entry.offv) && `SAME(g_entry[entry].u_entry.pav0) &&
          `SAME(g_entry[entry].u_entry.pav1) && `SAME(g_entry[entry].u_entry.frame0) &&
          `SAME(g_entry[entry].u_entry.frame1) && `SAME(g_entry[entry].u_entry.walk_wait) &&
          `SAME(g_entry[entry].u_entry.rei) && `SAME(g_entry[entry].u_entry.in_pass) &&
          `SAME(g_entry[entry].u_entry.exc) && `SAME(g_entry[entry].u_entry.datav) &&
          `SAME(g_entry[entry].u_entry.data) && `SAME(u_age.row_q[entry]);
  end

  always_comb begin
    queue_alike = `SAME(kill_q) && `SAME(kill_valid_q) && `SAME(page_we_q) && `SAME(page_va_q) &&
        `SAME(sq_free) && `SAME(sq_std_ready) && `SAME(sq_wake_std_valid) &&
        `SAME(sq_wake_std_thread) && `SAME(sq_wake_std_rob) && `SAME(sq_wake_drain_valid) &&
        `SAME(sq_wake_drain_thread) && `SAME(sq_wake_drain_rob) && `SAME(u_reissue.rei_rob_q) &&
        `SAME(u_reissue.sq_rei_valid) && `SAME(u_reissue.sq_rei_thread) &&
        `SAME(u_reissue.sq_rei_sq) && `SAME(u_reissue.sq_rei_va) &&
        `SAME(u_reissue.sq_rei_size) && `SAME(u_release.last_thread_q) &&
        `SAME(g_ring[0].u_ring.head_q) && `SAME(g_ring[0].u_ring.commit_q) &&
        `SAME(g_ring[0].u_ring.tail_q) && `SAME(g_ring[0].u_ring.count_q) &&
        `SAME(g_ring[0].u_ring.committed_count) && `SAME(g_ring[0].u_ring.head_onehot) &&
        `SAME(g_ring[1].u_ring.head_q) && `SAME(g_ring[1].u_ring.commit_q) &&
        `SAME(g_ring[1].u_ring.tail_q) && `SAME(g_ring[1].u_ring.count_q) &&
        `SAME(g_ring[1].u_ring.committed_count) && `SAME(g_ring[1].u_ring.head_onehot);
    for (int slot = 0; slot < SLOTS; slot++)
    queue_alike = queue_alike && `SAME(g_ring[0].u_ring.slot_q[slot]) &&
        `SAME(g_ring[1].u_ring.slot_q[slot]);

    if (!u_once.started) assume (&entry_alike && queue_alike);
    if (!u_once.flushed_q) assert (&entry_alike && queue_alike);
  end
`undef SAME

  // FIRST COPY CONSISTENT
  // The invariants of the conservation proof, held on the first copy, keep every ring read on
  // its slots. A slot read past the last one is free in each copy and would split them.
  function automatic logic [PTR_W-1:0] slot_at(input logic [PTR_W-1:0] head,
                                               input logic [PTR_W-1:0] offset);
    logic [PTR_W:0] sum;
    sum = head + offset;
    slot_at = sum >= SLOTS ? PTR_W'(sum - SLOTS) : PTR_W'(sum);
  endfunction

  function automatic logic [LK_SQ_CNT_W-1:0] in_ring(input int t, input logic [IW-1:0] entry);
    in_ring = '0;
    for (int k = 0; k < SLOTS; k++)
    if (k < ring_a_count[t] && ring_a_slot[t][slot_at(ring_a_head_q[t], PTR_W'(k))] == entry)
      in_ring = in_ring + 1'b1;
  endfunction

  logic [IW-1:0] window_entry[2][SLOTS];
  logic [1:0] window_kill_ok;
  logic [N-1:0] entry_ok;
  logic [1:0] ring_ok;
  logic [LK_SQ_CNT_W-1:0] pending[2];
  logic [LK_SQ_CNT_W-1:0] live[2];
  logic [N-1:0] thread_a;

  always_comb begin
    for (int entry = 0; entry < N; entry++) thread_a[entry] = g_copy[0].u.thread[entry];

    // Program order and the 128-op window make every kill the youngest uncommitted entries of
    // its thread's ring, and the thread's alloc lane too once an entry is killed.
    for (int t = 0; t < 2; t++) begin
      window_kill_ok[t] = 1'b1;
      for (int k = 0; k < SLOTS; k++)
      window_entry[t][k] = ring_a_slot[t][slot_at(ring_a_head_q[t], PTR_W'(k))];
      for (int k = 0; k + 1 < SLOTS; k++)
      if (k + 1 < ring_a_count[t] && g_copy[0].u.kill[window_entry[t][k]] &&
          !g_copy[0].u.kill[window_entry[t][k+1]])
        window_kill_ok[t] = 1'b0;
      if (|(g_copy[0].u.kill & (t ? thread_a : ~thread_a)) &&
          g_copy[0].u.alloc_any && g_copy[0].u.alloc_lane_thread == t[0] &&
          !g_copy[0].u.alloc_killed)
        window_kill_ok[t] = 1'b0;
    end
    if (rst_n) assume (window_kill_ok == 2'b11);

    for (int t = 0; t < 2; t++) begin
      pending[t] = '0;
      live[t] = '0;
    end
    for (int entry = 0; entry < N; entry++) begin
      entry_ok[entry] = !(g_copy[0].u.valid[entry] && g_copy[0].u.sq_free[entry]) &&
          in_ring(0, IW'(entry)) == LK_SQ_CNT_W'(g_copy[0].u.valid[entry] && g_copy[0].u.thread[entry] == 1'b0) &&
          in_ring(1, IW'(entry)) == LK_SQ_CNT_W'(g_copy[0].u.valid[entry] && g_copy[0].u.thread[entry] == 1'b1) &&
          (!g_copy[0].u.kill_q[entry] ||
           (g_copy[0].u.sq_free[entry] && g_copy[0].u.kill_valid_q[g_copy[0].u.thread[entry]]));
      if (g_copy[0].u.kill_q[entry])
        pending[g_copy[0].u.thread[entry]] = pending[g_copy[0].u.thread[entry]] + 1'b1;
      if (g_copy[0].u.valid[entry])
        live[g_copy[0].u.thread[entry]] = live[g_copy[0].u.thread[entry]] + 1'b1;
    end
    for (int t = 0; t < 2; t++) begin
      ring_ok[t] = ring_a_count[t] <= SLOTS && ring_a_head_q[t] < SLOTS &&
          ring_a_committed_count[t] <= ring_a_count[t] && ring_a_count_q[t] == live[t] + pending[t] &&
          ring_a_tail_q[t] == slot_at(ring_a_head_q[t], PTR_W'(ring_a_count_q[t])) &&
          ring_a_commit_q[t] == slot_at(ring_a_head_q[t], PTR_W'(ring_a_committed_count[t])) &&
          (ring_a_count_q[t] == 0 || ring_a_head_onehot[t] == N'(1) << ring_a_slot[t][ring_a_head_q[t]]);
      for (int k = 0; k < SLOTS; k++)
      if (k < ring_a_count[t] &&
          g_copy[0].u.committed[window_entry[t][k]] != (k < ring_a_committed_count[t]))
        ring_ok[t] = 1'b0;
    end
    if (rst_n) assert (&entry_ok && &ring_ok);
  end

  // OTHER THREAD COMPARED
  logic [N-1:0] mine;
  logic [N-1:0] entry_same;
  logic ring_same;
  logic reissue_same;
  logic release_same;
  logic events_same;

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      mine[entry] = (g_copy[0].u.thread[entry] == other_q && (g_copy[0].u.valid[entry] || g_copy[0].u.linger[entry])) ||
          (g_copy[1].u.thread[entry] == other_q && (g_copy[1].u.valid[entry] || g_copy[1].u.linger[entry]));
      entry_same[entry] = g_copy[0].u.valid[entry] == g_copy[1].u.valid[entry] &&
          g_copy[0].u.linger[entry] == g_copy[1].u.linger[entry] && g_copy[0].u.thread[entry] == g_copy[1].u.thread[entry] &&
          g_copy[0].u.kind[entry] == g_copy[1].u.kind[entry] && g_copy[0].u.amo_op[entry] == g_copy[1].u.amo_op[entry] &&
          g_copy[0].u.aq[entry] == g_copy[1].u.aq[entry] &&
          g_copy[0].u.rob[entry] == g_copy[1].u.rob[entry] && g_copy[0].u.committed[entry] == g_copy[1].u.committed[entry] &&
          g_copy[0].u.offv[entry] == g_copy[1].u.offv[entry] && g_copy[0].u.pav0[entry] == g_copy[1].u.pav0[entry] &&
          g_copy[0].u.pav1[entry] == g_copy[1].u.pav1[entry] && g_copy[0].u.walk_wait[entry] == g_copy[1].u.walk_wait[entry] &&
          g_copy[0].u.rei[entry] == g_copy[1].u.rei[entry] && g_copy[0].u.in_pass[entry] == g_copy[1].u.in_pass[entry] &&
          g_copy[0].u.exc[entry] == g_copy[1].u.exc[entry] && g_copy[0].u.datav[entry] == g_copy[1].u.datav[entry] &&
          g_copy[0].u.sq_free[entry] == g_copy[1].u.sq_free[entry];

      // Fields that allocation leaves alone are compared once their own write has come.
      if (g_copy[0].u.offv[entry])
        entry_same[entry] = entry_same[entry] && g_copy[0].u.size[entry] == g_copy[1].u.size[entry] &&
            g_copy[0].u.mask0[entry] == g_copy[1].u.mask0[entry] && g_copy[0].u.mask1[entry] == g_copy[1].u.mask1[entry] &&
            g_copy[0].u.entry_offset[entry*LK_PAGE_OFF_W+:LK_PAGE_OFF_W] ==
            g_copy[1].u.entry_offset[entry*LK_PAGE_OFF_W+:LK_PAGE_OFF_W];
      // A half without bytes is PA-valid from S1 and has no frame.
      if (g_copy[0].u.pav0[entry] && g_copy[0].u.mask0[entry] != '0)
        entry_same[entry] = entry_same[entry] && g_copy[0].u.frame0[entry] == g_copy[1].u.frame0[entry];
      if (g_copy[0].u.pav1[entry] && g_copy[0].u.mask1[entry] != '0)
        entry_same[entry] = entry_same[entry] && g_copy[0].u.frame1[entry] == g_copy[1].u.frame1[entry];
      if (g_copy[0].u.datav[entry]) entry_same[entry] = entry_same[entry] && g_copy[0].u.data[entry] == g_copy[1].u.data[entry];
    end

    ring_same = ring_a_head_q[other_q] == ring_b_head_q[other_q] &&
        ring_a_commit_q[other_q] == ring_b_commit_q[other_q] &&
        ring_a_tail_q[other_q] == ring_b_tail_q[other_q] &&
        ring_a_count_q[other_q] == ring_b_count_q[other_q] &&
        ring_a_committed_count[other_q] == ring_b_committed_count[other_q] &&
        g_copy[0].u.kill_valid_q[other_q] == g_copy[1].u.kill_valid_q[other_q];
    for (int k = 0; k < SLOTS; k++) begin
      logic [PTR_W:0] slot;
      slot = ring_a_head_q[other_q] + k;
      if (slot >= SLOTS) slot = slot - SLOTS;
      if (k < ring_a_count_q[other_q])
        ring_same = ring_same && ring_a_slot[other_q][PTR_W'(slot)] ==
            ring_b_slot[other_q][PTR_W'(slot)];
    end
    if (ring_a_count_q[other_q] != 0)
      ring_same = ring_same && ring_a_head_onehot[other_q] ==
          ring_b_head_onehot[other_q];

    reissue_same = !((g_copy[0].u.sq_rei_valid && g_copy[0].u.sq_rei_thread == other_q) ||
                     (g_copy[1].u.sq_rei_valid && g_copy[1].u.sq_rei_thread == other_q)) ||
        (g_copy[0].u.sq_rei_valid == g_copy[1].u.sq_rei_valid && g_copy[0].u.sq_rei_thread == g_copy[1].u.sq_rei_thread &&
         g_copy[0].u.sq_rei_sq == g_copy[1].u.sq_rei_sq && g_copy[0].u.sq_rei_va == g_copy[1].u.sq_rei_va &&
         g_copy[0].u.sq_rei_size == g_copy[1].u.sq_rei_size);

    // A fence carries no size or address.
    release_same = !((g_copy[0].u.sq_rel_valid && g_copy[0].u.sq_rel_thread == other_q) ||
                     (g_copy[1].u.sq_rel_valid && g_copy[1].u.sq_rel_thread == other_q)) ||
        (g_copy[0].u.sq_rel_valid == g_copy[1].u.sq_rel_valid && g_copy[0].u.sq_rel_thread == g_copy[1].u.sq_rel_thread &&
         g_copy[0].u.release_onehot == g_copy[1].u.release_onehot && g_copy[0].u.sq_rel_kind == g_copy[1].u.sq_rel_kind &&
         g_copy[0].u.sq_rel_rob == g_copy[1].u.sq_rel_rob && g_copy[0].u.sq_rel_mask0 == g_copy[1].u.sq_rel_mask0 &&
         g_copy[0].u.sq_rel_mask1 == g_copy[1].u.sq_rel_mask1 && g_copy[0].u.sq_rel_data == g_copy[1].u.sq_rel_data &&
         (g_copy[0].u.sq_rel_mask0 == '0 ||
          (g_copy[0].u.sq_rel_size == g_copy[1].u.sq_rel_size && g_copy[0].u.sq_rel_word0 == g_copy[1].u.sq_rel_word0)) &&
         (g_copy[0].u.sq_rel_mask1 == '0 || g_copy[0].u.sq_rel_word1 == g_copy[1].u.sq_rel_word1));

    events_same = g_copy[0].u.sq_std_ready[other_q] == g_copy[1].u.sq_std_ready[other_q] &&
        g_copy[0].u.sq_order_busy[other_q] == g_copy[1].u.sq_order_busy[other_q] &&
        (!((g_copy[0].u.sq_wake_std_valid && g_copy[0].u.sq_wake_std_thread == other_q) ||
           (g_copy[1].u.sq_wake_std_valid && g_copy[1].u.sq_wake_std_thread == other_q)) ||
         (g_copy[0].u.sq_wake_std_valid == g_copy[1].u.sq_wake_std_valid &&
          g_copy[0].u.sq_wake_std_thread == g_copy[1].u.sq_wake_std_thread &&
          g_copy[0].u.sq_wake_std_rob == g_copy[1].u.sq_wake_std_rob));

    if (check_q && rst_n)
      assert (&(entry_same | ~mine) && ring_same && reissue_same && release_same && events_same);
  end

endmodule

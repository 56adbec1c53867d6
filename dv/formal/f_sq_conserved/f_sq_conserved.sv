module f_sq_conserved #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,

    // Core lanes
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [31:0] alloc_rob,
    input logic [1:0] alloc_ready,
    input logic [2:0] pick_index,
    input logic [3:0] cmt_valid,
    input logic [3:0] cmt_thread,
    input logic [11:0] cmt_kind,
    input logic [1:0] kill_valid,
    input logic [15:0] kill_rob,

    // Store-address and store-data pipes
    input logic sta_s1_valid,
    input logic [2:0] sta_s1_sq,
    input logic [5:0] sta_s1_offset,
    input logic [1:0] sta_s1_size,
    input logic sta_s2_valid,
    input logic [2:0] sta_s2_sq,
    input logic sta_s2_half,
    input logic sta_s2_miss,
    input logic sta_s2_fault,
    input logic sta_s2_frame,
    input logic [1:0] walk_done,
    input logic sq_rei_ready,
    input logic std_valid,
    input logic std_thread,
    input logic [2:0] std_sq,

    // Store buffer
    input logic [1:0] sq_rel_ready,
    input logic [1:0] sq_rel_pair_ready
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = SQ_ENTRIES;
  localparam IW = LK_SQ_IDX_W;
  localparam SLOTS = LK_SQ_CAP;
  localparam PTR_W = $clog2(SLOTS);
  localparam CNT_W = LK_SQ_CNT_W;

  // RESET
  // Reset is held in the first cycle and may come again at any time.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && !reset_request;

  // ALLOCATION
  // The allocation unit is replaced by its port rules: the first valid store-kind lane takes
  // a free entry while its thread is ready.
  logic [N-1:0] free_q;
  logic [N-1:0] owner_q;
  logic [4*IW-1:0] alloc_sq;
  logic [3:0] alloc_sq_we;
  logic [N-1:0] taken;
  logic [1:0] new_stores;
  logic [CNT_W-1:0] held[2];
  wire [N-1:0] sq_free;
  wire [N*8-1:0] sq_rob;
  logic [31:0] cmt_rob;

  always_comb begin
    logic seen;
    seen = 1'b0;
    alloc_sq = '0;
    alloc_sq_we = '0;
    taken = '0;
    new_stores = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_valid[lane] && alloc_kind[lane*3+:3] != LK_KIND_LOAD && !seen) begin
        alloc_sq[lane*IW+:IW] = pick_index;
        if (alloc_ready[alloc_thread[lane]]) begin
          alloc_sq_we[lane] = 1'b1;
          taken[pick_index] = 1'b1;
          new_stores[alloc_thread[lane]] = 1'b1;
        end
        seen = 1'b1;
      end
    end
    held = '{'0, '0};
    for (int entry = 0; entry < N; entry++)
    if (!free_q[entry]) held[owner_q[entry]] = held[owner_q[entry]] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q  <= '1;
      owner_q <= '0;
    end else begin
      free_q  <= (free_q & ~taken) | sq_free;
      owner_q <= (owner_q & ~taken) | (new_stores[1] ? taken : '0);
    end
  end

  // The page offset carries the bits that decide the masks and the line split, and the
  // frame bit whether the two halves share a page.
  lk_sq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_thread        (alloc_thread),
      .alloc_kind          (alloc_kind),
      .alloc_amo_op        (16'd0),
      .alloc_aq            (4'd0),
      .alloc_rob           (alloc_rob),
      .alloc_sq_we         (alloc_sq_we),
      .alloc_sq            (alloc_sq),
      .sta_s1_valid        (sta_s1_valid),
      .sta_s1_sq           (sta_s1_sq),
      .sta_s1_va           ({42'd0, sta_s1_offset}),
      .sta_s1_size         (sta_s1_size),
      .sta_s2_valid        (sta_s2_valid),
      .sta_s2_sq           (sta_s2_sq),
      .sta_s2_half         (sta_s2_half),
      .sta_s2_miss         (sta_s2_miss),
      .sta_s2_fault        (sta_s2_fault),
      .sta_s2_frame        ({27'd0, sta_s2_frame}),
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
      .std_data            (64'd0),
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
      .kill_valid          (kill_valid),
      .kill_rob            (kill_rob[7:0]),
      .sq_free             (sq_free),
      .sb_drain_valid      (1'b0),
      .sb_drain_thread     (1'b0),
      .sb_drain_rob        (8'd0),
      .sq_wake_drain_valid (),
      .sq_wake_drain_thread(),
      .sq_wake_drain_rob   (),
      .sq_order_busy       (),
      .sq_fwd_valid        (),
      .sq_fwd_thread       (),
      .sq_fwd_kind         (),
      .sq_fwd_rob          (sq_rob),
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

  // STATE UNDER PROOF
  wire [N-1:0] valid = u_sq.valid;
  wire [N-1:0] committed = u_sq.committed;
  wire [N-1:0] kill = u_sq.kill;
  wire [N-1:0] thread;
  wire [PTR_W-1:0] ring_head[2];
  wire [CNT_W-1:0] ring_count[2];
  wire [CNT_W-1:0] ring_count_q[2];
  wire [PTR_W-1:0] ring_tail[2];
  wire [PTR_W-1:0] ring_commit[2];
  wire [N-1:0] ring_head_hot[2];
  wire [CNT_W-1:0] ring_committed[2];
  wire [IW-1:0] ring_commit_index[2];
  wire [IW-1:0] ring_slot[2][SLOTS];

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    assign thread[entry] = u_sq.thread[entry];
  end
  assign ring_head[0] = u_sq.g_ring[0].u_ring.head_q;
  assign ring_head[1] = u_sq.g_ring[1].u_ring.head_q;
  assign ring_count[0] = u_sq.g_ring[0].u_ring.count;
  assign ring_count[1] = u_sq.g_ring[1].u_ring.count;
  assign ring_count_q[0] = u_sq.g_ring[0].u_ring.count_q;
  assign ring_count_q[1] = u_sq.g_ring[1].u_ring.count_q;
  assign ring_tail[0] = u_sq.g_ring[0].u_ring.tail_q;
  assign ring_tail[1] = u_sq.g_ring[1].u_ring.tail_q;
  assign ring_commit[0] = u_sq.g_ring[0].u_ring.commit_q;
  assign ring_commit[1] = u_sq.g_ring[1].u_ring.commit_q;
  assign ring_head_hot[0] = u_sq.g_ring[0].u_ring.head_onehot;
  assign ring_head_hot[1] = u_sq.g_ring[1].u_ring.head_onehot;
  assign ring_committed[0] = u_sq.g_ring[0].u_ring.committed_count;
  assign ring_committed[1] = u_sq.g_ring[1].u_ring.committed_count;
  assign ring_commit_index[0] = u_sq.g_ring[0].u_ring.commit_index;
  assign ring_commit_index[1] = u_sq.g_ring[1].u_ring.commit_index;
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign ring_slot[0][slot] = u_sq.g_ring[0].u_ring.slot_q[slot];
    assign ring_slot[1][slot] = u_sq.g_ring[1].u_ring.slot_q[slot];
  end

  function automatic logic [7:0] rob_of(input logic [IW-1:0] entry);
    rob_of = sq_rob[entry*8+:8];
  endfunction

  function automatic logic [PTR_W-1:0] slot_at(input logic [PTR_W-1:0] head,
                                               input logic [PTR_W-1:0] offset);
    logic [PTR_W:0] sum;
    sum = head + offset;
    slot_at = sum >= SLOTS ? PTR_W'(sum - SLOTS) : PTR_W'(sum);
  endfunction

  // COMMIT AND KILL
  logic [2:0] commit_stores;
  logic commit_thread;
  logic [IW-1:0] window_entry[2][SLOTS];
  logic [1:0] window_kill_ok;

  always_comb begin
    commit_stores = '0;
    commit_thread = 1'b0;
    cmt_rob = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] != LK_KIND_LOAD) begin
        commit_stores = commit_stores + 3'd1;
        commit_thread = cmt_thread[lane];
        cmt_rob[lane*8+:8] = rob_of(ring_commit_index[cmt_thread[lane]]);
      end
    end

    // Program order and the 128-op window make every kill the youngest uncommitted entries of
    // its thread's ring, and the thread's alloc lane too once an entry is killed.
    for (int t = 0; t < 2; t++) begin
      window_kill_ok[t] = 1'b1;
      for (int k = 0; k < SLOTS; k++) window_entry[t][k] = ring_slot[t][slot_at(ring_head[t], PTR_W'(k))];
      for (int k = 0; k + 1 < SLOTS; k++)
      if (k + 1 < ring_count[t] && kill[window_entry[t][k]] && !kill[window_entry[t][k+1]])
        window_kill_ok[t] = 1'b0;
      if (|(kill & (t ? thread : ~thread)) && u_sq.alloc_any && u_sq.alloc_lane_thread == t[0] &&
          !u_sq.alloc_killed)
        window_kill_ok[t] = 1'b0;
    end
  end

  // INPUT RULES
  always_comb begin
    if (rst_n) begin
      assume (window_kill_ok == 2'b11);

      // No thread passes its cap, and picks are free
      assume (held[0] + CNT_W'(new_stores[0]) <= LK_SQ_CAP);
      assume (held[1] + CNT_W'(new_stores[1]) <= LK_SQ_CAP);
      assume (pick_index < N && (taken == '0 || free_q[pick_index]));

      // One store-kind commit, the thread's next uncommitted entry, never faulted or killed
      assume (commit_stores <= 3'd1);
      if (commit_stores != 0) begin
        assume (ring_committed[commit_thread] < ring_count[commit_thread]);
        assume (!u_sq.exc[ring_commit_index[commit_thread]]);
        assume (!kill[ring_commit_index[commit_thread]]);
      end

      // Pipe writes name a valid entry, and the pair ready implies the ready
      assume (!sta_s1_valid || (sta_s1_sq < N && valid[sta_s1_sq]));
      assume (!sta_s2_valid || (sta_s2_sq < N && valid[sta_s2_sq]));
      assume (!std_valid || std_sq < N);
      assume ((sq_rel_pair_ready & ~sq_rel_ready) == 2'b00);
    end
  end

  // CONSERVATION
  // Every entry is in exactly one place: the free vector, its thread's ring (valid) or the
  // one-cycle release to the allocation unit after a release or a kill.
  function automatic logic [CNT_W-1:0] in_ring(input int t, input logic [IW-1:0] entry);
    in_ring = '0;
    for (int k = 0; k < SLOTS; k++)
    if (k < ring_count[t] && ring_slot[t][slot_at(ring_head[t], PTR_W'(k))] == entry)
      in_ring = in_ring + 1'b1;
  endfunction

  // Checks and the invariants that make them inductive feed one assertion.
  logic [N-1:0] entry_ok;
  logic [1:0] ring_ok;
  logic [CNT_W-1:0] pending[2];
  logic [CNT_W-1:0] live[2];

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      pending[t] = '0;
      live[t] = '0;
    end
    for (int entry = 0; entry < N; entry++) begin
      entry_ok[entry] = 2'(free_q[entry]) + valid[entry] + sq_free[entry] == 2'd1 &&
          in_ring(0, IW'(entry)) == CNT_W'(valid[entry] && thread[entry] == 1'b0) &&
          in_ring(1, IW'(entry)) == CNT_W'(valid[entry] && thread[entry] == 1'b1) &&
          (free_q[entry] || owner_q[entry] == thread[entry]) &&
          (!u_sq.kill_q[entry] || (sq_free[entry] && u_sq.kill_valid_q[thread[entry]]));
      if (u_sq.kill_q[entry]) pending[thread[entry]] = pending[thread[entry]] + 1'b1;
      if (valid[entry]) live[thread[entry]] = live[thread[entry]] + 1'b1;
    end
    for (int t = 0; t < 2; t++) begin
      logic [PTR_W-1:0] head_slot;
      head_slot = ring_head[t];
      ring_ok[t] = ring_count[t] <= SLOTS && ring_head[t] < SLOTS &&
          ring_committed[t] <= ring_count[t] && ring_count_q[t] == live[t] + pending[t] &&
          ring_tail[t] == slot_at(ring_head[t], PTR_W'(ring_count_q[t])) &&
          ring_commit[t] == slot_at(ring_head[t], PTR_W'(ring_committed[t])) &&
          (ring_count_q[t] == 0 || ring_head_hot[t] == N'(1) << ring_slot[t][head_slot]);
      for (int k = 0; k < SLOTS; k++)
      if (k < ring_count[t] && committed[window_entry[t][k]] != (k < ring_committed[t]))
        ring_ok[t] = 1'b0;
    end
    if (rst_n) assert (&entry_ok && &ring_ok);
  end

endmodule

module f_lq_conserved #(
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
    input logic [15:0] rob_base,
    input logic [1:0] alloc_ready,
    input logic [2:0] pick_valid,
    input logic [8:0] pick_index,
    input logic [3:0] cmt_valid,
    input logic [3:0] cmt_thread,
    input logic [11:0] cmt_kind,
    input logic [1:0] kill_valid,
    input logic [15:0] kill_rob,
    input logic [1:0] viol_kill,
    input logic [7:0] viol_rob,
    input logic flt_walk_ready
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam SLOTS = LK_LQ_CAP;
  localparam SLOT_W = $clog2(LK_LQ_CAP + 1);

  // RESET
  // Reset is held in the first cycle and may come again at any time.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && !reset_request;

  // ALLOCATION
  // The allocation unit is replaced by its port rules: up to three picks of distinct free
  // entries, taken by the valid load lanes in ordinal order while their thread is ready.
  logic [N-1:0] free_q;
  logic [4*IW-1:0] alloc_lq;
  logic [3*N-1:0] alloc_lq_pick;
  logic [2:0] alloc_lq_take;
  logic [3:0] alloc_lq_we;
  logic [N-1:0] taken;
  logic [2:0] pick_ok;
  wire [N-1:0] lq_free;
  wire [N-1:0] lq_epoch;
  wire [N*8-1:0] lq_rob;
  logic [31:0] cmt_rob;

  always_comb begin
    logic [1:0] ordinal;
    ordinal = 2'd0;
    alloc_lq = '0;
    alloc_lq_we = '0;
    alloc_lq_take = '0;
    for (int pick = 0; pick < 3; pick++) begin
      alloc_lq_pick[pick*N+:N] = pick_valid[pick] ? N'(1) << pick_index[pick*3+:IW] : '0;
      pick_ok[pick] = !pick_valid[pick] || (pick_index[pick*3+:3] < N &&
                                            free_q[pick_index[pick*3+:IW]]);
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_valid[lane] && alloc_kind[lane*3+:3] == LK_KIND_LOAD && ordinal != 2'd3) begin
        alloc_lq[lane*IW+:IW] = pick_index[ordinal*3+:IW];
        if (alloc_ready[alloc_thread[lane]]) begin
          alloc_lq_we[lane] = 1'b1;
          alloc_lq_take[ordinal] = 1'b1;
        end
        ordinal = ordinal + 2'd1;
      end
    end
    taken = alloc_lq_pick[0+:N] & {N{alloc_lq_take[0]}} |
        alloc_lq_pick[N+:N] & {N{alloc_lq_take[1]}} | alloc_lq_pick[2*N+:N] & {N{alloc_lq_take[2]}};
  end

  // Owners of held entries, for the thread cap
  logic [N-1:0] owner_q;
  logic [N-1:0] taken_one;
  logic [LK_LQ_CNT_W-1:0] held[2];
  logic [2:0] new_loads[2];

  always_comb begin
    taken_one = '0;
    new_loads = '{3'd0, 3'd0};
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane]) begin
      new_loads[alloc_thread[lane]] = new_loads[alloc_thread[lane]] + 3'd1;
      if (alloc_thread[lane]) taken_one[alloc_lq[lane*IW+:IW]] = 1'b1;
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
      free_q  <= (free_q & ~taken) | lq_free;
      owner_q <= (owner_q & ~taken) | taken_one;
    end
  end

  // ROB IDS
  // Each thread's loads take ROB ids in program order from a count that starts anywhere at
  // reset. The ids of other ops between them change no kill's choice of loads, so the count
  // steps by one per load.
  logic [7:0] rob_next_q[2];
  logic [7:0] rob_next[2];
  logic [31:0] alloc_rob;

  always_comb begin
    rob_next = rob_next_q;
    alloc_rob = '0;
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane]) begin
      alloc_rob[lane*8+:8] = rob_next[alloc_thread[lane]];
      rob_next[alloc_thread[lane]] = rob_next[alloc_thread[lane]] + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_next_q[0] <= rob_base[7:0];
      rob_next_q[1] <= rob_base[15:8];
    end else begin
      rob_next_q <= rob_next;
    end
  end

  // The acquire bit, the PC and the stage, park, wake and search ports are tied off. None of
  // them writes an entry's live, removing, thread or slot state, the ring or the age matrix, so
  // the property and its invariants read nothing that they reach.
  lk_lq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_lq (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_thread     (alloc_thread),
      .alloc_kind       (alloc_kind),
      .alloc_aq         (4'd0),
      .alloc_rob        (alloc_rob),
      .alloc_pc         ({4 * LK_PC_W{1'b0}}),
      .alloc_lq_we      (alloc_lq_we),
      .alloc_lq         (alloc_lq),
      .alloc_lq_pick    (alloc_lq_pick),
      .alloc_lq_take    (alloc_lq_take),
      .alloc_sq_we      (4'd0),
      .fence_busy       (2'd0),
      .ord_valid        (1'b0),
      .ord_thread       (1'b0),
      .ord_rob          (8'd0),
      .s2_valid         (2'd0),
      .s2_lq            ({2 * IW{1'b0}}),
      .s2_epoch         (2'd0),
      .s2_half          (2'd0),
      .s2_word          (74'd0),
      .s2_mask          (16'd0),
      .s2_va            ({2 * LK_VA_W{1'b0}}),
      .s2_size          (4'd0),
      .s2_signed        (2'd0),
      .s2_split         (2'd0),
      .s3_flt_valid     (2'd0),
      .s3_flt_lq        ({2 * IW{1'b0}}),
      .s3_flt_epoch     (2'd0),
      .s3_flt_half      (2'd0),
      .s3_flt_idx       (36'd0),
      .s4_valid         (2'd0),
      .s4_lq            ({2 * IW{1'b0}}),
      .s4_epoch         (2'd0),
      .s4_half          (2'd0),
      .s4_exec          (2'd0),
      .s4_fwd_sq        (2'd0),
      .s4_fwd_rob       (16'd0),
      .s4_fwd_sb        (2'd0),
      .park_valid       (2'd0),
      .park_lq          ({2 * IW{1'b0}}),
      .park_epoch       (2'd0),
      .park_reason      (6'd0),
      .park_event       (16'd0),
      .wake_std_valid   (1'b0),
      .wake_std_thread  (1'b0),
      .wake_std_rob     (8'd0),
      .wake_drain_valid (1'b0),
      .wake_drain_thread(1'b0),
      .wake_drain_rob   (8'd0),
      .wake_fill_valid  (1'b0),
      .wake_fill_mshr   (4'd0),
      .rei_valid        (),
      .rei_ready        (1'b1),
      .rei_thread       (),
      .rei_lq           (),
      .rei_epoch        (),
      .rei_rob          (),
      .rei_va           (),
      .rei_size         (),
      .rei_signed       (),
      .rei_split        (),
      .cmt_valid        (cmt_valid),
      .cmt_thread       (cmt_thread),
      .cmt_rob          (cmt_rob),
      .cmt_kind         (cmt_kind),
      .kill_valid       (kill_valid),
      .kill_rob         (kill_rob[7:0]),
      .viol_kill        (viol_kill),
      .viol_rob         (viol_rob),
      .flt_walk_ready   (flt_walk_ready),
      .rm_thread        (),
      .rm_flt_valid     (),
      .rm_flt_idx       (),
      .lq_free          (lq_free),
      .lq_epoch         (lq_epoch),
      .lq_rob           (lq_rob),
      .lq_flt_ins       (),
      .scam_valid       (1'b0),
      .scam_thread      (1'b0),
      .scam_rob         (8'd0),
      .scam_word        (74'd0),
      .scam_mask        (16'd0),
      .scam_hit         (),
      .scam_ld_rob      (),
      .scam_ld_pc       (),
      .lsnap_valid      (8'd0),
      .lsnap_thread     (8'd0),
      .lsnap_pipe_valid (4'd0),
      .lsnap_pipe_lq    ({4 * IW{1'b0}}),
      .lsnap_pipe_half  (4'd0),
      .lcam_valid       (1'b0),
      .lcam_hot         (8'd0),
      .lcam_line        (34'd0),
      .lcam_hit         (),
      .lcam_ld_rob      (),
      .lcam_ld_pc       ()
  );

  // STATE UNDER PROOF
  wire [N-1:0] live = u_lq.entry_live;
  wire [N-1:0] removing = u_lq.entry_removing;
  wire [N-1:0] thread = u_lq.entry_thread;
  wire [SLOT_W-1:0] ring_head[2];
  wire [SLOT_W-1:0] ring_count[2];
  wire [SLOT_W-1:0] ring_tail[2];
  wire [IW-1:0] ring_slot[2][SLOTS];
  wire [3*IW-1:0] head_entry[2];

  assign ring_head[0] = u_lq.u_ring0.head_q;
  assign ring_head[1] = u_lq.u_ring1.head_q;
  assign ring_count[0] = u_lq.u_ring0.count_q;
  assign ring_count[1] = u_lq.u_ring1.count_q;
  assign ring_tail[0] = u_lq.u_ring0.tail_q;
  assign ring_tail[1] = u_lq.u_ring1.tail_q;
  assign head_entry[0] = u_lq.head_entry0;
  assign head_entry[1] = u_lq.head_entry1;
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign ring_slot[0][slot] = u_lq.u_ring0.slot_entry_q[slot];
    assign ring_slot[1][slot] = u_lq.u_ring1.slot_entry_q[slot];
  end

  function automatic logic [7:0] rob_of(input logic [IW-1:0] entry);
    rob_of = lq_rob[entry*8+:8];
  endfunction

  // COMMIT
  logic [2:0] pops[2];
  logic [2:0] commit_loads;

  always_comb begin
    pops[0] = '0;
    pops[1] = '0;
    commit_loads = '0;
    cmt_rob = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] == LK_KIND_LOAD) begin
        commit_loads = commit_loads + 3'd1;
        if (commit_loads <= 3'd3) begin
          if (cmt_thread[lane]) begin
            cmt_rob[lane*8+:8] = rob_of(head_entry[1][pops[1]*IW+:IW]);
            pops[1] = pops[1] + 3'd1;
          end else begin
            cmt_rob[lane*8+:8] = rob_of(head_entry[0][pops[0]*IW+:IW]);
            pops[0] = pops[0] + 3'd1;
          end
        end
      end
    end
  end

  // Program order and the 128-op window make every kill a suffix of its thread's ring and
  // lanes.
  logic [SLOT_W:0] position[N];
  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      logic [SLOT_W-1:0] slot;
      slot = u_lq.entry_slot[entry*SLOT_W+:SLOT_W];
      position[entry] = slot >= ring_head[thread[entry]] ?
          (SLOT_W + 1)'(slot - ring_head[thread[entry]]) :
          (SLOT_W + 1)'(slot + SLOTS - ring_head[thread[entry]]);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int first = 0; first < N; first++)
      for (int second = 0; second < N; second++)
      if (live[first] && live[second] && thread[first] == thread[second] &&
          position[first] < position[second])
        assume (!(u_lq.kill_mask[first] && !u_lq.kill_mask[second]));
      for (int t = 0; t < 2; t++) begin
        logic seen;
        seen = |(u_lq.kill_mask & (t ? thread : ~thread));
        for (int lane = 0; lane < 4; lane++)
        if (alloc_lq_we[lane] && alloc_thread[lane] == t[0]) begin
          if (seen) assume (u_lq.lane_kill[t*4+lane]);
          seen = seen || u_lq.lane_kill[t*4+lane];
        end
      end
    end
  end

  // INPUT RULES
  always_comb begin
    if (rst_n) begin
      // No thread passes its cap
      assume (held[0] + new_loads[0] <= LK_LQ_CAP && held[1] + new_loads[1] <= LK_LQ_CAP);

      // Picks are distinct free entries, and a taken pick is a valid one
      assume (pick_ok == 3'b111);
      for (int pick = 0; pick < 3; pick++) begin
        assume (!alloc_lq_take[pick] || pick_valid[pick]);
        for (int other = 0; other < pick; other++)
        assume (!(pick_valid[pick] && pick_valid[other] &&
                  pick_index[pick*3+:3] == pick_index[other*3+:3]));
      end

      // At most three load commits, each its thread's next ring entry and older than the kill
      assume (commit_loads <= 3'd3);
      for (int t = 0; t < 2; t++) begin
        assume (pops[t] <= ring_count[t]);
        for (int k = 0; k < 3; k++)
        if (k < pops[t])
          assume (!u_lq.kill_mask[head_entry[t][k*IW+:IW]]);
      end
    end
  end

  // CONSERVATION
  // Every entry is in exactly one place: the free vector, its thread's ring (live), the
  // removal walk (removing) or the one-cycle release to the allocation unit. A live entry
  // names its own slot in its thread's ring window, and every slot of a window names a live
  // entry of the thread that names that slot back. As entries name one slot each, this is the
  // same as each live entry sitting in exactly one slot of the two windows, and it needs no
  // count.
  function automatic logic [SLOT_W-1:0] slot_at(input logic [SLOT_W-1:0] head,
                                                 input logic [SLOT_W-1:0] offset);
    logic [SLOT_W:0] sum;
    sum = head + offset;
    slot_at = sum >= SLOTS ? SLOT_W'(sum - SLOTS) : SLOT_W'(sum);
  endfunction

  // A slot is in the window when its distance from the head is below the count.
  function automatic logic in_window(input logic t, input logic [SLOT_W-1:0] slot);
    logic [SLOT_W:0] offset;
    offset = slot >= ring_head[t] ? (SLOT_W + 1)'(slot) - ring_head[t] :
        (SLOT_W + 1)'(slot) + SLOTS - ring_head[t];
    in_window = offset < ring_count[t];
  endfunction

  // Checks and the invariants that make them inductive feed one assertion.
  logic [N-1:0] entry_ok;
  logic [1:0] ring_ok;
  logic [N-1:0] order_ok;

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      logic [SLOT_W-1:0] slot;
      slot = u_lq.entry_slot[entry*SLOT_W+:SLOT_W];
      entry_ok[entry] = 3'(free_q[entry]) + live[entry] + removing[entry] + lq_free[entry] == 3'd1 &&
          (free_q[entry] || owner_q[entry] == thread[entry]) &&
          (!live[entry] || (slot < SLOTS && ring_slot[thread[entry]][slot] == entry &&
                            in_window(thread[entry], slot)));

      // The age matrix orders the live entries of a thread as their ring does.
      order_ok[entry] = !u_lq.older[entry*N+entry];
      for (int other = 0; other < N; other++)
      if (live[entry] && live[other] && thread[entry] == thread[other] &&
          position[other] < position[entry])
        order_ok[entry] = order_ok[entry] && u_lq.older[entry*N+other] &&
            !u_lq.older[other*N+entry];
    end
    for (int t = 0; t < 2; t++) begin
      ring_ok[t] = ring_count[t] <= SLOTS && ring_head[t] < SLOTS &&
          ring_tail[t] == slot_at(ring_head[t], ring_count[t]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [IW-1:0] named;
        named = ring_slot[t][slot];
        if (in_window(t[0], SLOT_W'(slot)))
          ring_ok[t] = ring_ok[t] && live[named] && thread[named] == t[0] &&
              u_lq.entry_slot[named*SLOT_W+:SLOT_W] == SLOT_W'(slot);
      end
    end
    if (rst_n) assert (&entry_ok && &ring_ok && &order_ok);
  end

endmodule

// Bound checker of the load queue.
module lk_lq_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    alloc_thread,
    alloc_rob,
    alloc_sq_we,
    fence_busy,
    ord_valid,
    ord_thread,
    ord_rob,
    alloc_lq_we,
    alloc_lq,
    alloc_kill,
    s3_flt_valid,
    s3_flt_lq,
    s3_flt_epoch,
    s3_flt_half,
    park_valid,
    park_reason,
    cmt_valid,
    cmt_thread,
    cmt_rob,
    cmt_kind,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,
    lsnap_valid,
    lsnap_thread,
    lsnap_pipe_valid,
    lsnap_pipe_lq,
    lsnap_pipe_half,
    rei_valid,
    rei_ready,
    rei_lq,
    rei_thread,
    rei_rob,
    rm_flt_valid,
    lq_free,
    entry_live,
    entry_removing,
    entry_parked,
    entry_woken,
    entry_thread,
    entry_epoch,
    entry_addressed,
    entry_flt_ins,
    entry_fwd_sq,
    entry_fwd_sb,
    entry_rob,
    entry_slot,
    kill_mask,
    pop_mask,
    head_entry0,
    head_entry1,
    rollback_valid,
    ring_head0,
    ring_tail0,
    ring_count0,
    ring_head1,
    ring_tail1,
    ring_count1
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam SLOT_W = $clog2(LK_LQ_CAP + 1);
  localparam SLOTS = LK_LQ_CAP;

  input logic clk;
  input logic rst_n;
  input logic [3:0] alloc_thread;
  input logic [31:0] alloc_rob;
  input logic [3:0] alloc_sq_we;
  input logic [1:0] fence_busy;
  input logic ord_valid;
  input logic ord_thread;
  input logic [7:0] ord_rob;
  input logic [3:0] alloc_lq_we;
  input logic [4*IW-1:0] alloc_lq;
  input logic [3:0] alloc_kill;
  input logic [1:0] s3_flt_valid;
  input logic [2*IW-1:0] s3_flt_lq;
  input logic [1:0] s3_flt_epoch;
  input logic [1:0] s3_flt_half;
  input logic [1:0] park_valid;
  input logic [5:0] park_reason;
  input logic [3:0] cmt_valid;
  input logic [3:0] cmt_thread;
  input logic [31:0] cmt_rob;
  input logic [11:0] cmt_kind;
  input logic [1:0] kill_valid;
  input logic [7:0] kill_rob;
  input logic [1:0] viol_kill;
  input logic [7:0] viol_rob;
  input logic [LK_PROBE_QUEUE-1:0] lsnap_valid;
  input logic [LK_PROBE_QUEUE-1:0] lsnap_thread;
  input logic [3:0] lsnap_pipe_valid;
  input logic [4*IW-1:0] lsnap_pipe_lq;
  input logic [3:0] lsnap_pipe_half;
  input logic rei_valid;
  input logic rei_ready;
  input logic [IW-1:0] rei_lq;
  input logic rei_thread;
  input logic [7:0] rei_rob;
  input logic [9:0] rm_flt_valid;
  input logic [N-1:0] lq_free;
  input logic [N-1:0] entry_live;
  input logic [N-1:0] entry_removing;
  input logic [N-1:0] entry_parked;
  input logic [N-1:0] entry_woken;
  input logic [N-1:0] entry_thread;
  input logic [N-1:0] entry_epoch;
  input logic [2*N-1:0] entry_addressed;
  input logic [2*N-1:0] entry_flt_ins;
  input logic [2*N-1:0] entry_fwd_sq;
  input logic [2*N-1:0] entry_fwd_sb;
  input logic [N*8-1:0] entry_rob;
  input logic [N*SLOT_W-1:0] entry_slot;
  input logic [N-1:0] kill_mask;
  input logic [N-1:0] pop_mask;
  input logic [3*IW-1:0] head_entry0;
  input logic [3*IW-1:0] head_entry1;
  input logic [1:0] rollback_valid;
  input logic [SLOT_W-1:0] ring_head0;
  input logic [SLOT_W-1:0] ring_tail0;
  input logic [SLOT_W-1:0] ring_count0;
  input logic [SLOT_W-1:0] ring_head1;
  input logic [SLOT_W-1:0] ring_tail1;
  input logic [SLOT_W-1:0] ring_count1;

  // Wrap-aware compare within the 128-op window
  function automatic logic killed_by(input logic [7:0] rob, input logic [7:0] from);
    logic [7:0] distance;
    distance  = rob - from;
    killed_by = !distance[7];
  endfunction

  // Core flush or violation of the thread, from the sampled kills
  function automatic logic killed_in(input logic [1:0] core, input logic [7:0] core_from,
                                     input logic [1:0] viol, input logic [7:0] viol_from,
                                     input logic thread, input logic [7:0] rob);
    killed_in = (core[thread] && killed_by(rob, core_from)) ||
        (viol[thread] && killed_by(rob, viol_from));
  endfunction

  // SHADOW OF HELD ENTRIES
  // An entry is held from its allocation until the cycle its free is reported.
  logic [N-1:0] held_q;
  logic [N-1:0] alloc_hot;
  always_comb begin
    alloc_hot = '0;
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane]) alloc_hot[alloc_lq[lane*IW+:IW]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else held_q <= (held_q & ~lq_free) | alloc_hot;
  end

  // NO ENTRY LOST OR HELD TWICE
  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    a_one_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q[entry] == (entry_live[entry] || entry_removing[entry] || lq_free[entry]) &&
      $onehot0({entry_live[entry], entry_removing[entry], lq_free[entry]}));

    // A live entry sits in its own thread's ring, inside the window from head.
    a_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_live[entry] |->
      (entry_thread[entry] ?
         (u_ring1.slot_entry_q[entry_slot[entry*SLOT_W+:SLOT_W]] == entry &&
          (entry_slot[entry*SLOT_W+:SLOT_W] + SLOTS - ring_head1) % SLOTS < ring_count1) :
         (u_ring0.slot_entry_q[entry_slot[entry*SLOT_W+:SLOT_W]] == entry &&
          (entry_slot[entry*SLOT_W+:SLOT_W] + SLOTS - ring_head0) % SLOTS < ring_count0)));

    // A live entry behind its ring's head keeps the ROB id of the load in the slot before it.
    logic [SLOT_W-1:0] prior_slot;
    logic [IW-1:0] prior_entry;
    assign prior_slot = SLOT_W'((int'(entry_slot[entry*SLOT_W+:SLOT_W]) + SLOTS - 1) % SLOTS);
    assign prior_entry = entry_thread[entry] ? u_ring1.slot_entry_q[prior_slot] :
        u_ring0.slot_entry_q[prior_slot];

    a_prior_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_live[entry] &&
      entry_slot[entry*SLOT_W+:SLOT_W] != (entry_thread[entry] ? ring_head1 : ring_head0) |->
      u_retire.prior_rob_q[entry*8+:8] == entry_rob[prior_entry*8+:8]);

    a_wait_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_parked[entry] && entry_woken[entry]) &&
      (!(entry_parked[entry] || entry_woken[entry]) || entry_live[entry]));

    a_forward_source :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_fwd_sq[entry] && entry_fwd_sb[entry]) &&
      !(entry_fwd_sq[N+entry] && entry_fwd_sb[N+entry]));

    // Each thread's kill covers exactly its own live entries from its ROB id on.
    a_kill_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill_mask[entry] == (entry_live[entry] && killed_in(kill_valid, kill_rob, viol_kill, viol_rob,
                                                          entry_thread[entry], entry_rob[entry*8+:8])));

    a_pop_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      pop_mask[entry] |-> entry_live[entry] && !kill_mask[entry]);

    // An entry whose thread has no kill keeps its state, whatever the other thread's kill does.
    a_other_thread_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      (kill_valid | viol_kill) != 2'b00 && !kill_valid[entry_thread[entry]] &&
      !viol_kill[entry_thread[entry]] && entry_live[entry] &&
      !pop_mask[entry] |=> entry_live[entry] && $stable(entry_rob[entry*8+:8]) &&
      $stable(entry_thread[entry]));
  end

  a_alloc_free_only :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_hot & held_q) == '0);
  a_free_held_only :
  assert property (@(posedge clk) disable iff (!rst_n) (lq_free & ~held_q) == '0);

  // RINGS
  function automatic int live_of(input logic [N-1:0] live, input logic [N-1:0] thread,
                                 input int t);
    live_of = 0;
    for (int i = 0; i < N; i++) if (live[i] && thread[i] == t[0]) live_of++;
  endfunction

  a_ring0_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_count0 == live_of(entry_live, entry_thread, 0) && ring_count0 <= SLOTS &&
    (ring_tail0 + SLOTS - ring_head0) % SLOTS == ring_count0 % SLOTS);
  a_ring1_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_count1 == live_of(entry_live, entry_thread, 1) && ring_count1 <= SLOTS &&
    (ring_tail1 + SLOTS - ring_head1) % SLOTS == ring_count1 % SLOTS);

  // A thread's tail rolls back exactly when its own kill takes one of its entries.
  for (genvar thread = 0; thread < 2; thread++) begin : g_thread
    a_rollback_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
      rollback_valid[thread] == |(kill_mask & (thread ? entry_thread : ~entry_thread)));
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_lane_kill :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_kill[lane] == (alloc_lq_we[lane] && killed_in(kill_valid, kill_rob, viol_kill, viol_rob,
                                                          alloc_thread[lane], alloc_rob[lane*8+:8])));
  end

  // COMMIT NAMES THE HEAD
  logic [1:0] ordinal[2];
  logic [3:0] commit_ok;
  always_comb begin
    ordinal[0] = 0;
    ordinal[1] = 0;
    commit_ok  = '1;
    for (int lane = 0; lane < 4; lane++) begin
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] == LK_KIND_LOAD) begin
        logic [IW-1:0] head;
        head = cmt_thread[lane] ? head_entry1[ordinal[1]*IW+:IW] : head_entry0[ordinal[0]*IW+:IW];
        commit_ok[lane] = entry_live[head] && entry_thread[head] == cmt_thread[lane] &&
            entry_rob[head*8+:8] == cmt_rob[lane*8+:8] &&
            ordinal[cmt_thread[lane]] < (cmt_thread[lane] ? ring_count1 : ring_count0);
        ordinal[cmt_thread[lane]]++;
      end
    end
  end

  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok == 4'hf);

  // CAPS AND RESERVATIONS
  function automatic int held_of(input logic [N-1:0] held, input logic [N-1:0] thread,
                                 input int t);
    held_of = 0;
    for (int i = 0; i < N; i++) if (held[i] && thread[i] == t[0]) held_of++;
  endfunction

  int held0, held1;
  assign held0 = held_of(held_q, entry_thread, 0);
  assign held1 = held_of(held_q, entry_thread, 1);

  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n) held0 <= LK_LQ_CAP && held1 <= LK_LQ_CAP);
  a_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held0 > LK_LQ_RSV ? held0 - LK_LQ_RSV : 0) + (held1 > LK_LQ_RSV ? held1 - LK_LQ_RSV : 0)
    <= LK_LQ_SHARED);

  // NEIGHBOUR RULES
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    a_insert_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      s3_flt_valid[pipe] |->
      entry_live[s3_flt_lq[pipe*IW+:IW]] &&
      entry_epoch[s3_flt_lq[pipe*IW+:IW]] == s3_flt_epoch[pipe] &&
      !entry_flt_ins[s3_flt_half[pipe]*N+s3_flt_lq[pipe*IW+:IW]]);
    a_park_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_valid[pipe] |->
      park_reason[pipe*3+:3] inside {LK_RPL_STDATA, LK_RPL_PARTIAL, LK_RPL_ATOMIC, LK_RPL_MISS});
  end

  // A load that the pipes name at a line event is past its stage 2, so its half has a PA.
  wire [1:0] snap_threads = {
    |(lsnap_valid & lsnap_thread), |(lsnap_valid & ~lsnap_thread)
  };
  for (genvar lane = 0; lane < 4; lane++) begin : g_snap
    a_snapshot_pipe_addressed :
    assert property (@(posedge clk) disable iff (!rst_n)
      lsnap_pipe_valid[lane] && entry_live[lsnap_pipe_lq[lane*IW+:IW]] &&
      snap_threads[entry_thread[lsnap_pipe_lq[lane*IW+:IW]]] |->
      entry_addressed[lsnap_pipe_half[lane]*N+lsnap_pipe_lq[lane*IW+:IW]]);
  end

  // ORDERING LISTS
  // Every listed fence or acquire is incomplete, so the store side must show it as busy. Ops
  // complete in program order, and a load is ordered exactly while its thread's list head is
  // older than it.
  localparam ORDER_SLOTS = LK_SQ_CAP + 1;

  int order_count[2];
  logic [7:0] order_head[2];
  logic [1:0] order_behind;  // the completion names a listed op behind the head

  always_comb begin
    order_count[0] = int'(u_entries.g_order[0].count_q);
    order_count[1] = int'(u_entries.g_order[1].count_q);
    order_head[0] = u_entries.g_order[0].head_rob;
    order_head[1] = u_entries.g_order[1].head_rob;
    order_behind = '0;
    for (int k = 1; k < ORDER_SLOTS; k++) begin
      if (k < order_count[0] && u_entries.g_order[0].op_rob_q[
          (int'(u_entries.g_order[0].head_q) + k) % ORDER_SLOTS] == ord_rob)
        order_behind[0] = 1'b1;
      if (k < order_count[1] && u_entries.g_order[1].op_rob_q[
          (int'(u_entries.g_order[1].head_q) + k) % ORDER_SLOTS] == ord_rob)
        order_behind[1] = 1'b1;
    end
  end

  function automatic logic orders_load(input logic [7:0] op, input logic [7:0] load);
    logic [7:0] distance;
    distance = load - op - 8'd1;
    orders_load = !distance[7];
  endfunction

  a_order_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_sq_we));

  for (genvar thread = 0; thread < 2; thread++) begin : g_order
    a_order_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      order_count[thread] != 0 |-> fence_busy[thread]);
    a_order_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      order_count[thread] <= ORDER_SLOTS &&
      !(order_count[thread] == ORDER_SLOTS && u_entries.order_push[thread] &&
        !u_entries.order_pop[thread]));
    a_order_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(ord_valid && ord_thread == thread && order_behind[thread]));
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_ordered
    a_ordered_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_live[entry] |->
      u_entries.g_entry[entry].ordered_q ==
      (order_count[entry_thread[entry]] != 0 &&
       orders_load(order_head[entry_thread[entry]], entry_rob[entry*8+:8])));
  end

  // OUTPUT HANDSHAKES
  a_rei_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rei_valid && !rei_ready && !kill_mask[rei_lq] |=> rei_valid && $stable(rei_lq));
  // The register drops its load by its own thread and ROB id, so it must still match the entry.
  a_rei_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rei_valid |-> entry_live[rei_lq] && entry_thread[rei_lq] == rei_thread &&
    entry_rob[rei_lq*8+:8] == rei_rob);
  // Every removal lane with a filter half frees its own entry in the same cycle.
  logic [2:0] rm_lanes;
  always_comb begin
    rm_lanes = '0;
    for (int lane = 0; lane < 5; lane++)
    if (rm_flt_valid[2*lane] || rm_flt_valid[2*lane+1]) rm_lanes = rm_lanes + 3'd1;
  end

  a_rm_flt :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(lq_free) >= rm_lanes);


  // CONSERVATION AND FLUSH ISOLATION
  // Each live entry sits in exactly one slot of the two ring windows, and a removing or
  // released entry in none.
  function automatic int window_hits(input int entry);
    window_hits = 0;
    for (int k = 0; k < int'(ring_count0); k++)
    if (u_ring0.slot_entry_q[(int'(ring_head0) + k) % SLOTS] == entry) window_hits++;
    for (int k = 0; k < int'(ring_count1); k++)
    if (u_ring1.slot_entry_q[(int'(ring_head1) + k) % SLOTS] == entry) window_hits++;
  endfunction

  int hits[N];
  always_comb for (int entry = 0; entry < N; entry++) hits[entry] = window_hits(entry);

  for (genvar entry = 0; entry < N; entry++) begin : g_conserved
    a_window_once :
    assert property (@(posedge clk) disable iff (!rst_n) hits[entry] == (entry_live[entry] ? 1 : 0));
  end

  // A kill of one thread, by the core flush or the violation, leaves the other thread's ring
  // pointers to its own pushes and pops.
  logic [1:0] any_kill;
  assign any_kill = kill_valid | viol_kill;

  logic [5:0] kept_pushes;  // per thread
  always_comb begin
    kept_pushes = '0;
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane] && !alloc_kill[lane])
      kept_pushes[alloc_thread[lane]*3+:3] = kept_pushes[alloc_thread[lane]*3+:3] + 3'd1;
  end

  function automatic logic [SLOT_W-1:0] ring_step(input logic [SLOT_W-1:0] slot,
                                                  input logic [2:0] step);
    ring_step = SLOT_W'((int'(slot) + int'(step)) % SLOTS);
  endfunction

  // The cycle before is kept in registers of the checker rather than read through $past, so that
  // every simulator compares the same values.
  for (genvar thread = 0; thread < 2; thread++) begin : g_isolated
    logic [SLOT_W-1:0] head_now, tail_now, count_now;
    logic [2:0] kept_now, popped_now;
    logic [SLOT_W-1:0] head_then, tail_then, count_then;
    logic [2:0] kept_then, popped_then;
    logic sibling_killed_then;
    assign head_now   = thread ? ring_head1 : ring_head0;
    assign tail_now   = thread ? ring_tail1 : ring_tail0;
    assign count_now  = thread ? ring_count1 : ring_count0;
    assign kept_now   = kept_pushes[thread*3+:3];
    assign popped_now = 3'(thread ? u_retire.pop_count1 : u_retire.pop_count0);

    always_ff @(posedge clk or negedge rst_n)
      if (!rst_n) sibling_killed_then <= 1'b0;
      else sibling_killed_then <= any_kill[1-thread] && !any_kill[thread];

    always_ff @(posedge clk) begin
      head_then   <= head_now;
      tail_then   <= tail_now;
      count_then  <= count_now;
      kept_then   <= kept_now;
      popped_then <= popped_now;
    end

    a_ring_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      sibling_killed_then |->
      head_now == ring_step(head_then, popped_then) &&
      tail_now == ring_step(tail_then, kept_then) &&
      count_now == SLOT_W'(count_then + kept_then - popped_then));
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_entry_isolated
    a_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      any_kill != 2'b00 && !any_kill[entry_thread[entry]] &&
      (entry_live[entry] || entry_removing[entry]) && !pop_mask[entry] && !u_retire.walk_mask[entry] &&
      !alloc_hot[entry] |=>
      $stable(entry_live[entry]) && $stable(entry_removing[entry]) &&
      $stable(entry_thread[entry]) && $stable(entry_epoch[entry]) &&
      $stable(entry_rob[entry*8+:8]) && $stable(entry_slot[entry*SLOT_W+:SLOT_W]));
  end

  a_rei_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rei_valid && !rei_ready && !any_kill[rei_thread] |=>
    rei_valid && $stable(rei_lq) && $stable(rei_rob));

endmodule

bind lk_lq lk_lq_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_lq_chk (
    .*
);

// Bound checker of the store queue.
module lk_sq_chk #(
    parameter LQ_ENTRIES = 72,
    parameter SQ_ENTRIES = 56,
    parameter FLT_COUNTERS = 512,
    // Thread cap of the size include, which sizes each ring.
    parameter int RING_SLOTS = SQ_ENTRIES - ((SQ_ENTRIES * 3 / 14 < 1) ? 1 : SQ_ENTRIES * 3 / 14)
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_sq_we,
    input logic [3:0] cmt_valid,
    input logic [3:0] cmt_thread,
    input logic [31:0] cmt_rob,
    input logic [11:0] cmt_kind,
    input logic sta_s1_valid,
    input logic [$clog2(SQ_ENTRIES)-1:0] sta_s1_sq,
    input logic sta_s2_valid,
    input logic [$clog2(SQ_ENTRIES)-1:0] sta_s2_sq,
    input logic [1:0] kill_valid,
    input logic [1:0] viol_kill,
    input logic alloc_do,
    input logic alloc_lane_thread,
    input logic sq_rei_valid,
    input logic sq_rei_ready,
    input logic [$clog2(SQ_ENTRIES)-1:0] sq_rei_sq,
    input logic [47:0] sq_rei_va,
    input logic rei_killed,
    input logic sq_rel_valid,
    input logic [1:0] sq_rel_ready,
    input logic [1:0] sq_rel_pair_ready,
    input logic sq_rel_thread,
    input logic [7:0] sq_rel_rob,
    input logic [36:0] sq_rel_word0,
    input logic [36:0] sq_rel_word1,
    input logic [7:0] sq_rel_mask1,
    input logic [SQ_ENTRIES-1:0] sq_free,
    input logic [SQ_ENTRIES-1:0] valid,
    input logic [SQ_ENTRIES-1:0] linger,
    input logic [SQ_ENTRIES-1:0] committed,
    input logic [SQ_ENTRIES-1:0] exc,
    input logic [SQ_ENTRIES-1:0] kill,
    input logic [SQ_ENTRIES-1:0] rei,
    input logic [SQ_ENTRIES-1:0] in_pass,
    input logic [SQ_ENTRIES-1:0] rei_grant,
    input logic rei_load,
    input logic [SQ_ENTRIES-1:0] alloc_we_entry,
    input logic [SQ_ENTRIES-1:0] release_onehot,
    input logic [SQ_ENTRIES-1:0] release_we_entry,
    input logic [SQ_ENTRIES-1:0] commit_we_entry,
    input logic [SQ_ENTRIES-1:0] sq_fwd_thread,
    input logic [SQ_ENTRIES*8-1:0] sq_fwd_rob,
    input logic [SQ_ENTRIES*SQ_ENTRIES-1:0] sq_fwd_younger,
    input logic [$clog2(SQ_ENTRIES+1)-1:0] count0,
    input logic [$clog2(SQ_ENTRIES+1)-1:0] count1,
    input logic [$clog2(SQ_ENTRIES+1)-1:0] committed0,
    input logic [$clog2(SQ_ENTRIES+1)-1:0] committed1,
    input logic [$clog2(SQ_ENTRIES)-1:0] slots0[0:RING_SLOTS-1],
    input logic [$clog2(SQ_ENTRIES)-1:0] slots1[0:RING_SLOTS-1],
    input int unsigned head0,
    input int unsigned head1,
    input logic [SQ_ENTRIES-1:0] head_onehot0,
    input logic [SQ_ENTRIES-1:0] head_onehot1
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int N = SQ_ENTRIES;
  localparam int SLOTS = RING_SLOTS;

  function automatic logic [7:0] rob_of(int entry);
    return sq_fwd_rob[entry*8+:8];
  endfunction

  function automatic logic older(logic [7:0] first, logic [7:0] second);
    logic [7:0] distance;
    distance = first - second;
    return distance[7];
  endfunction

  // RING CONTENTS
  // Every valid entry sits exactly once in its own thread's ring, between head and tail,
  // and the ring holds nothing else.
  function automatic logic rings_consistent();
    int seen  [N];
    int slot;
    int entry;
    for (int i = 0; i < N; i++) seen[i] = 0;
    for (int k = 0; k < int'(count0); k++) begin
      slot  = (int'(head0) + k) % SLOTS;
      entry = int'(slots0[slot]);
      if (entry >= N || !valid[entry] || sq_fwd_thread[entry] != 1'b0) return 1'b0;
      seen[entry]++;
    end
    for (int k = 0; k < int'(count1); k++) begin
      slot  = (int'(head1) + k) % SLOTS;
      entry = int'(slots1[slot]);
      if (entry >= N || !valid[entry] || sq_fwd_thread[entry] != 1'b1) return 1'b0;
      seen[entry]++;
    end
    for (int i = 0; i < N; i++) begin
      if (seen[i] != (valid[i] ? 1 : 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Ring order is ROB order, and the committed prefix is exactly the committed entries.
  function automatic logic rings_ordered();
    int entry;
    int previous;
    for (int t = 0; t < 2; t++) begin
      previous = -1;
      for (int k = 0; k < int'(t == 0 ? count0 : count1); k++) begin
        entry = int'(t == 0 ? slots0[(int'(head0)+k)%SLOTS] : slots1[(int'(head1)+k)%SLOTS]);
        if (entry >= N) return 1'b0;
        // ROB ids are compared only between uncommitted entries, since the core may reuse
        // the id of a committed op.
        if (previous >= 0 && !committed[previous] && !older(rob_of(previous), rob_of(entry)))
          return 1'b0;
        if (committed[entry] != (k < int'(t == 0 ? committed0 : committed1))) return 1'b0;
        if (previous >= 0 && !sq_fwd_younger[entry*N+previous]) return 1'b0;
        previous = entry;
      end
    end
    return 1'b1;
  endfunction

  logic ring_ok;
  logic order_ok;

  always_comb ring_ok = rings_consistent();
  always_comb order_ok = rings_ordered();

  assert property (@(posedge clk) disable iff (!rst_n) ring_ok);

  // The registered head entry is the entry in the head slot of a ring that holds any.
  assert property (@(posedge clk) disable iff (!rst_n)
      count0 != 0 |-> head_onehot0 == (SQ_ENTRIES'(1) << slots0[head0]));
  assert property (@(posedge clk) disable iff (!rst_n)
      count1 != 0 |-> head_onehot1 == (SQ_ENTRIES'(1) << slots1[head1]));
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) committed0 <= count0 && committed1 <= count1);

  // NO ENTRY LOST OR HELD TWICE
  assert property (@(posedge clk) disable iff (!rst_n) (valid & linger) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_we_entry & (valid | linger)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (sq_free & valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_we_entry));
  assert property (@(posedge clk) disable iff (!rst_n) $countones(alloc_valid & alloc_sq_we) <= 1);

  // An entry leaves valid only by release or kill, and each departure frees it once.
  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[entry] && !release_we_entry[entry] && !kill[entry] |=> valid[entry]);
    assert property (@(posedge clk) disable iff (!rst_n)
        release_we_entry[entry] || kill[entry] |=> sq_free[entry] && linger[entry] == $past(
        release_we_entry[entry]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) sq_free[entry] |=> !sq_free[entry]);
  end

  // RELEASE
  // A thread is offered only while its ready is high, and a store across two lines only
  // while its pair ready is high, so every offer is taken.
  logic two_lines;
  always_comb two_lines = sq_rel_mask1 != '0 && sq_rel_word1[36:3] != sq_rel_word0[36:3];

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_we_entry));
  assert property (@(posedge clk) disable iff (!rst_n) sq_rel_valid |-> sq_rel_ready[sq_rel_thread]);
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rel_valid && two_lines |-> sq_rel_pair_ready[sq_rel_thread]);

  // Released entry
  int release_index;
  always_comb begin
    release_index = 0;
    for (int e = 0; e < N; e++) if (release_onehot[e]) release_index = e;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rel_valid |-> $onehot(release_onehot) && release_we_entry == release_onehot);
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rel_valid |-> valid[release_index] && committed[release_index] &&
                       sq_fwd_thread[release_index] == sq_rel_thread);

  // A release is the oldest entry of its thread by allocation order.
  function automatic logic release_oldest();
    for (int j = 0; j < N; j++) begin
      if (valid[j] && j != release_index && sq_fwd_thread[j] == sq_rel_thread &&
          !sq_fwd_younger[j*N+release_index])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  logic oldest_ok;
  always_comb oldest_ok = release_oldest();

  assert property (@(posedge clk) disable iff (!rst_n) sq_rel_valid |-> oldest_ok);

  // COMMIT
  logic [7:0] commit_rob;
  logic commit_any;
  logic commit_thread;
  always_comb begin
    commit_any = 1'b0;
    commit_rob = '0;
    commit_thread = 1'b0;
    for (int lane = 3; lane >= 0; lane--) begin
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] != LK_KIND_LOAD) begin
        commit_any = 1'b1;
        commit_rob = cmt_rob[lane*8+:8];
        commit_thread = cmt_thread[lane];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      cmt_valid & {cmt_kind[11:9] != 3'd0, cmt_kind[8:6] != 3'd0,
                              cmt_kind[5:3] != 3'd0, cmt_kind[2:0] != 3'd0}
  ) <= 1);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit_we_entry));
  for (genvar entry = 0; entry < N; entry++) begin : g_commit
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_we_entry[entry] |-> valid[entry] && !committed[entry] &&
                                   rob_of(
        entry
    ) == commit_rob);
  end
  assert property (@(posedge clk) disable iff (!rst_n) commit_any |-> commit_we_entry != '0);
  assert property (@(posedge clk) disable iff (!rst_n) (commit_we_entry & exc) == '0);

  // FLUSH
  for (genvar entry = 0; entry < N; entry++) begin : g_flush
    assert property (@(posedge clk) disable iff (!rst_n)
        kill[entry] |-> (kill_valid[sq_fwd_thread[entry]] || viol_kill[sq_fwd_thread[entry]]) &&
        !committed[entry]);
  end

  // An alloc lane of a killed thread is younger than the kill, so it never pushes.
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_do && kill_valid[alloc_lane_thread]));

  // Ring and committed counts move only by the thread's own pushes, commits, releases
  // and kills, so a kill of one thread leaves the other's ring alone.
  int expected_count[2];
  int expected_committed[2];
  logic expected_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_ready <= 1'b0;
    end else begin
      expected_ready <= 1'b1;
      for (int t = 0; t < 2; t++) begin
        expected_count[t] <= int'(t == 0 ? count0 : count1) +
            ((alloc_do && alloc_lane_thread == t[0]) ? 1 : 0) -
            $countones(
            release_we_entry & (t == 0 ? ~sq_fwd_thread : sq_fwd_thread)
        ) - $countones(
            kill & (t == 0 ? ~sq_fwd_thread : sq_fwd_thread)
        );
        expected_committed[t] <= int'(t == 0 ? committed0 : committed1) +
            ((commit_any && commit_thread == t[0]) ? 1 : 0) -
            $countones(
            release_we_entry & (t == 0 ? ~sq_fwd_thread : sq_fwd_thread)
        );
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      expected_ready |-> int'(count0) == expected_count[0] && int'(count1) == expected_count[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_ready |-> int'(committed0) == expected_committed[0] &&
                         int'(committed1) == expected_committed[1]);

  // RE-ISSUE PICK
  // The pick is the oldest waiting entry by allocation order, chosen before the kill of the
  // cycle. A killed pick grants nothing, so the other thread never takes its place.
  logic [N-1:0] rei_expected;
  always_comb begin
    logic [N-1:0] waiting;
    waiting = rei & valid & ~in_pass;
    rei_expected = '0;
    for (int e = 0; e < N; e++) begin
      logic older_waiting;
      older_waiting = 1'b0;
      for (int o = 0; o < N; o++)
      if (o != e && waiting[o] && sq_fwd_younger[e*N+o]) older_waiting = 1'b1;
      rei_expected[e] = waiting[e] && !older_waiting && !kill[e];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rei_grant == rei_expected);
  assert property (@(posedge clk) disable iff (!rst_n) rei_load |-> rei_expected != '0);

  // RE-ISSUE REGISTER
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rei_valid && !sq_rei_ready && !rei_killed |=>
          sq_rei_valid && $stable(
      sq_rei_sq
  ) && $stable(
      sq_rei_va
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sq_rei_valid |-> valid[sq_rei_sq]);
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rei_valid && rei_killed && !sq_rei_ready |=> !sq_rei_valid);

  // PIPE WRITES
  assert property (@(posedge clk) disable iff (!rst_n) sta_s1_valid |-> valid[sta_s1_sq]);
  assert property (@(posedge clk) disable iff (!rst_n) sta_s2_valid |-> valid[sta_s2_sq]);


  // CONSERVATION AND FLUSH ISOLATION
  // An entry is held from its allocation until its free, and while held it is either in its
  // ring or on the free port, never both.
  logic [N-1:0] held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else held_q <= (held_q & ~sq_free) | alloc_we_entry;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (valid | sq_free) == held_q);
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_we_entry & held_q & ~sq_free) == '0);

  // A kill of one thread, by the core flush or the violation, leaves the other thread's entries
  // and held re-issue alone.
  logic [1:0] any_kill;
  assign any_kill = kill_valid | viol_kill;

  for (genvar entry = 0; entry < N; entry++) begin : g_isolated
    assert property (@(posedge clk) disable iff (!rst_n)
        any_kill != 2'b00 && !any_kill[sq_fwd_thread[entry]] && valid[entry] &&
        !release_we_entry[entry] |=>
        valid[entry] && !sq_free[entry] && $stable(sq_fwd_thread[entry]) &&
        $stable(sq_fwd_rob[entry*8+:8]) && (committed[entry] || !$past(committed[entry])));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rei_valid && !sq_rei_ready && any_kill != 2'b00 &&
      !any_kill[sq_fwd_thread[sq_rei_sq]] |=> sq_rei_valid && $stable(sq_rei_sq));

endmodule

bind lk_sq lk_sq_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_sq_chk (
    .count0    (g_ring[0].u_ring.count),
    .count1    (g_ring[1].u_ring.count),
    .committed0(g_ring[0].u_ring.committed_count),
    .committed1(g_ring[1].u_ring.committed_count),
    .slots0    (g_ring[0].u_ring.slot_q),
    .slots1    (g_ring[1].u_ring.slot_q),
    .head0     (g_ring[0].u_ring.head_q),
    .head1     (g_ring[1].u_ring.head_q),
    .head_onehot0(g_ring[0].u_ring.head_onehot),
    .head_onehot1(g_ring[1].u_ring.head_onehot),
    .*
);

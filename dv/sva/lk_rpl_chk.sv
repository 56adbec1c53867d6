// Bound checker of the replay queue.
module lk_rpl_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] thr_active,
    input logic [1:0] rpl_park_valid,
    input logic [1:0] ins_valid_s4,
    input logic [1:0] ins_thread_s4,
    input logic [15:0] ins_rob_s4,
    input logic [5:0] ins_reason_s4,
    input logic [1:0] over_cap,
    input logic flush_valid,
    input logic flush_thread,
    input logic [7:0] flush_rob,
    input logic dis_viol_valid,
    input logic dis_viol_thread,
    input logic [7:0] dis_viol_rob,
    input logic [1:0] kill_valid,
    input logic [15:0] kill_rob,
    input logic [15:0] entry_valid,
    input logic [15:0] entry_woken,
    input logic [15:0] entry_drop,
    input logic [15:0] entry_thread,
    input logic [16*8-1:0] entry_rob,
    input logic [16*3-1:0] entry_reason,
    input logic [15:0] entry_epoch,
    input logic [15:0] take_mask,
    input logic [1:0] ins_lost,
    input logic [1:0] rpl_rei_valid,
    input logic [1:0] agu_rei_ready,
    input logic [1:0] rpl_rei_thread,
    input logic [1:0] rpl_rei_split,
    input logic [15:0] rpl_rei_rob,
    input logic [1:0] rpl_rei_epoch,
    input logic [7:0] rei_entry,
    input logic [9:0] rpl_credit,
    input logic [15:0] entry_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LK_RPL_ENTRIES;

  // FLUSH ISOLATION
  // A thread is killed only when the core flush or the violation names it, and its sibling's
  // entries stay until they are re-issued or go stale.
  for (genvar thread = 0; thread < 2; thread++) begin : g_kill_named
    assert property (@(posedge clk) disable iff (!rst_n)
        kill_valid[thread] |->
        (flush_valid && flush_thread == thread) || (dis_viol_valid && dis_viol_thread == thread));
  end

  for (genvar entry = 0; entry < 16; entry++) begin : g_entry_isolated
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && kill_valid != 2'b00 && !kill_valid[entry_thread[entry]] &&
        !take_mask[entry] && !entry_drop[entry] |=>
        entry_valid[entry] && $stable(entry_thread[entry]) && $stable(entry_rob[entry*8+:8]) &&
        $stable(entry_epoch[entry]));
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_drop[entry] && kill_valid != 2'b00 |-> kill_valid[entry_thread[entry]] ||
        u_entries.entry_stale[entry]);
  end

  // The oldest ready load of each thread is a single entry, so a re-issue register never
  // takes a mix of two.
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(u_issue.first0) && $onehot0(u_issue.first1));

  // AGE ORDER AND REGISTER OWNERSHIP
  // Two valid entries of a thread have distinct ROB ids, which the age matrix orders, and a
  // re-issue register holds an issuing entry that the other register does not hold.
  function automatic logic ordered_by_rob();
    logic [7:0] distance;
    for (int entry = 0; entry < N; entry++)
    for (int other = 0; other < N; other++) begin
      if (other != entry && entry_valid[entry] && entry_valid[other] &&
          entry_thread[other] == entry_thread[entry]) begin
        distance = entry_rob[entry*8+:8] - entry_rob[other*8+:8];
        if (distance == 8'd0) return 1'b0;
        if (u_entries.older[entry*N+other] != !distance[7]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_age_by_rob :
  assert property (@(posedge clk) disable iff (!rst_n) ordered_by_rob());

  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_issuing
    a_rei_issuing :
    assert property (@(posedge clk) disable iff (!rst_n)
      rpl_rei_valid[pipe] |-> u_entries.entry_issuing[rei_entry[pipe*4+:4]]);
  end

  a_rei_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    rpl_rei_valid == 2'b11 |-> rei_entry[3:0] != rei_entry[7:4]);

  function automatic logic at_or_after(logic [7:0] rob, logic [7:0] from);
    logic [7:0] distance;
    distance = rob - from;
    return !distance[7];
  endfunction

  function automatic logic is_wait(logic [2:0] reason);
    return reason == LK_RPL_STDATA || reason == LK_RPL_PARTIAL || reason == LK_RPL_ATOMIC;
  endfunction

  // OCCUPANCY AND WAITS
  int occupancy[2];
  int waits[2];

  always_comb begin
    for (int thread = 0; thread < 2; thread++) begin
      occupancy[thread] = 0;
      waits[thread] = 0;
      for (int entry = 0; entry < N; entry++) begin
        if (entry_valid[entry] && entry_thread[entry] == thread) begin
          occupancy[thread]++;
          if (is_wait(entry_reason[entry*3+:3])) waits[thread]++;
        end
      end
    end
  end

  // Sibling activity over this cycle and the seven before it, and the
  // re-issues taken in the last four cycles, which may still insert again. A
  // split inserts from its upper half one cycle later, so its take counts for
  // five cycles.
  logic [7:0] active_history[2];
  int takes[2][4];
  int split_takes[2][5];
  int reissued[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_history[0] <= '0;
      active_history[1] <= '0;
      takes <= '{default: 0};
      split_takes <= '{default: 0};
    end else begin
      active_history[0] <= {active_history[0][6:0], thr_active[0]};
      active_history[1] <= {active_history[1][6:0], thr_active[1]};
      for (int thread = 0; thread < 2; thread++) begin
        for (int age = 3; age > 0; age--) takes[thread][age] <= takes[thread][age-1];
        for (int age = 4; age > 0; age--) split_takes[thread][age] <= split_takes[thread][age-1];
        takes[thread][0] <= (rpl_rei_valid[0] && agu_rei_ready[0] && rpl_rei_thread[0] == thread) +
            (rpl_rei_valid[1] && agu_rei_ready[1] && rpl_rei_thread[1] == thread);
        split_takes[thread][0] <=
            (rpl_rei_valid[0] && agu_rei_ready[0] && rpl_rei_split[0] && rpl_rei_thread[0] == thread) +
            (rpl_rei_valid[1] && agu_rei_ready[1] && rpl_rei_split[1] && rpl_rei_thread[1] == thread);
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < 2; thread++)
      reissued[thread] = takes[thread][0] + takes[thread][1] + takes[thread][2] + takes[thread][3] +
          split_takes[thread][4];
  end

  // OCCUPANCY COUNTED FOR CREDITS AND THE CAP FLAG
  // The entries at the start of the cycle, less the re-issues taken, plus the
  // stage 4 loads that insert or would insert but for the kill.
  int counted[2];
  int counted_q[2];

  always_comb begin
    int claimed_waits[2];
    for (int thread = 0; thread < 2; thread++) begin
      counted[thread] = occupancy[thread];
      claimed_waits[thread] = waits[thread];
    end
    for (int pipe = 0; pipe < 2; pipe++) begin
      if (rpl_rei_valid[pipe] && agu_rei_ready[pipe]) counted[rpl_rei_thread[pipe]]--;
    end
    for (int pipe = 0; pipe < 2; pipe++) begin
      logic thread;
      logic [2:0] reason;
      thread = ins_thread_s4[pipe];
      reason = ins_reason_s4[pipe*3+:3];
      if (ins_valid_s4[pipe] && reason != LK_RPL_MISS &&
          !(is_wait(reason) && (claimed_waits[thread] >= LK_RPL_WAIT_MAX || over_cap[thread]))) begin
        counted[thread]++;
        if (is_wait(reason)) claimed_waits[thread]++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) counted_q <= '{0, 0};
    else counted_q <= counted;
  end

  for (genvar thread = 0; thread < 2; thread++) begin : g_thread
    localparam int SIBLING = 1 - thread;

    // PER-THREAD CAP
    // Once the sibling has been active long enough, a thread grows beyond 8
    // only by its own re-issues coming back.
    int growth_limit;
    int held;
    logic sibling_settled;
    int growth_limit_q;
    logic sibling_settled_q;

    always_comb begin
      held = occupancy[thread];
      growth_limit = occupancy[thread] + reissued[thread];
      if (growth_limit < LK_RPL_SHARED_MAX) growth_limit = LK_RPL_SHARED_MAX;
      sibling_settled = &{active_history[SIBLING][6:0], thr_active[SIBLING]};
    end

    // Registered copies of the limit and the flag of the cycle before stand in
    // for |=> and $past, which Verilator misreads on variables declared in a
    // generate block. Reset clears the flag, as disable iff would end the attempt.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        growth_limit_q <= 0;
        sibling_settled_q <= 1'b0;
      end else begin
        growth_limit_q <= growth_limit;
        sibling_settled_q <= sibling_settled;
      end
    end

    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      sibling_settled_q |-> held <= growth_limit_q);

    a_wait_cap :
    assert property (@(posedge clk) disable iff (!rst_n) waits[thread] <= LK_RPL_WAIT_MAX);

    a_credit_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      thr_active[SIBLING] |=> rpl_credit[thread*5+:5] <= LK_RPL_SHARED_MAX);

    // ABOVE THE CAP
    // The flag follows the counted entries and re-issues in flight of the
    // cycle before, and while it is set no wait is inserted. It is never
    // below the exact count of the entries held.
    a_over_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      over_cap[thread] == (active_history[SIBLING][0] &&
                           counted_q[thread] + reissued[thread] > LK_RPL_SHARED_MAX));

    a_over_cap_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      (active_history[SIBLING][0] && occupancy[thread] + reissued[thread] > LK_RPL_SHARED_MAX) |->
      over_cap[thread]);

    for (genvar pipe = 0; pipe < 2; pipe++) begin : g_excess
      a_excess_parks :
      assert property (@(posedge clk) disable iff (!rst_n)
        (ins_valid_s4[pipe] && ins_thread_s4[pipe] == thread && over_cap[thread] &&
         is_wait(ins_reason_s4[pipe*3+:3]) &&
         !(kill_valid[thread] && at_or_after(ins_rob_s4[pipe*8+:8], kill_rob[thread*8+:8]))) |->
        rpl_park_valid[pipe]);
    end

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rpl_credit[thread*5+:5] <= LK_RPL_ENTRIES);

    // KILL SOURCES
    a_kill_source :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid[thread] == ((flush_valid && flush_thread == thread) ||
                             (dis_viol_valid && dis_viol_thread == thread)));

    a_kill_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid && flush_thread == thread && dis_viol_valid && dis_viol_thread == thread) |->
      kill_rob[thread*8+:8] == (at_or_after(dis_viol_rob, flush_rob) ? flush_rob : dis_viol_rob));
  end

  // NO INSERT BEYOND CREDITS
  a_no_lost_insert :
  assert property (@(posedge clk) disable iff (!rst_n) ins_lost == 2'b00);

  a_park_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rpl_park_valid & ~ins_valid_s4) == 2'b00);

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    // NO WAKE OR RE-ISSUE OF A DROPPED ENTRY
    a_drop_gone :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_drop[entry] |=> !(entry_valid[entry] && entry_woken[entry] &&
                              entry_rob[entry*8+:8] == $past(entry_rob[entry*8+:8]) &&
                              entry_epoch[entry] == $past(entry_epoch[entry])));

    // KILL TOUCHES ONLY ITS THREAD
    a_other_thread_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid[entry] && !kill_valid[entry_thread[entry]] && !take_mask[entry] &&
       !entry_drop[entry]) |=>
      entry_valid[entry] && entry_rob[entry*8+:8] == $past(entry_rob[entry*8+:8]));

    a_kill_hits :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid[entry] && kill_valid[entry_thread[entry]] &&
       at_or_after(entry_rob[entry*8+:8], kill_rob[entry_thread[entry]*8+:8])) |->
      entry_drop[entry]);
  end

  // RE-ISSUE REGISTERS NAME LIVE ENTRIES
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    a_rei_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      rpl_rei_valid[pipe] |->
      entry_valid[rei_entry[pipe*4+:4]] &&
      entry_thread[rei_entry[pipe*4+:4]] == rpl_rei_thread[pipe] &&
      entry_rob[rei_entry[pipe*4+:4]*8+:8] == rpl_rei_rob[pipe*8+:8] &&
      entry_epoch[rei_entry[pipe*4+:4]] == rpl_rei_epoch[pipe]);

    a_rei_not_killed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rpl_rei_valid[pipe] && kill_valid[rpl_rei_thread[pipe]] &&
       at_or_after(rpl_rei_rob[pipe*8+:8], kill_rob[rpl_rei_thread[pipe]*8+:8])) |=>
      !(rpl_rei_valid[pipe] && rpl_rei_rob[pipe*8+:8] == $past(rpl_rei_rob[pipe*8+:8]) &&
        rpl_rei_thread[pipe] == $past(rpl_rei_thread[pipe])));
  end

  // RE-ISSUE PROGRESS
  // A ready entry leaves within two cycles plus one per valid entry of its
  // thread that is older, counting only the cycles in which both pipes take
  // their registers. The count stops when a kill, an epoch drop or an insert
  // of an older load of the thread could make it longer.
  for (genvar entry = 0; entry < N; entry++) begin : g_progress
    logic watching_q;
    int ahead_q;
    int wait_q;
    int ahead;
    logic older_insert;

    always_comb begin
      ahead = 0;
      for (int other = 0; other < N; other++)
        if (other != entry && entry_valid[other] && entry_thread[other] == entry_thread[entry] &&
            entry_rob[other*8+:8] != entry_rob[entry*8+:8] &&
            at_or_after(entry_rob[entry*8+:8], entry_rob[other*8+:8]))
          ahead++;
      older_insert = 1'b0;
      for (int pipe = 0; pipe < 2; pipe++)
        if (ins_valid_s4[pipe] && ins_thread_s4[pipe] == entry_thread[entry] &&
            !at_or_after(ins_rob_s4[pipe*8+:8], entry_rob[entry*8+:8]))
          older_insert = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watching_q <= 1'b0;
        wait_q <= 0;
        ahead_q <= 0;
      end else if (!entry_valid[entry] || entry_drop[entry] || kill_valid != 2'b00 || older_insert) begin
        watching_q <= 1'b0;
        wait_q <= 0;
      end else if (!watching_q && entry_ready[entry]) begin
        watching_q <= 1'b1;
        ahead_q <= ahead;
        wait_q <= agu_rei_ready == 2'b11;
      end else if (watching_q && agu_rei_ready == 2'b11) begin
        wait_q <= wait_q + 1;
      end
    end

    a_reissued_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      watching_q && entry_valid[entry] |-> wait_q <= ahead_q + 2);
  end

endmodule

bind lk_rpl lk_rpl_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_rpl_chk (
    .*
);

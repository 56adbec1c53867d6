module rpl_ref #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    thr_active,
    ins_valid_s4,
    ins_thread_s4,
    ins_rob_s4,
    ins_lq_s4,
    ins_epoch_s4,
    ins_reason_s4,
    ins_event_s4,
    ins_va_s4,
    ins_size_s4,
    ins_signed_s4,
    ins_split_s4,
    rpl_park_valid,
    rpl_park_lq,
    rpl_park_epoch,
    rpl_park_reason,
    rpl_park_event,
    tlb_walk_done,
    dc_mshr_free,
    dc_mshr_count,
    sq_wake_std_valid,
    sq_wake_std_thread,
    sq_wake_std_rob,
    sq_wake_drain_valid,
    sq_wake_drain_thread,
    sq_wake_drain_rob,
    dis_probe_done,
    lq_epoch,
    rpl_rei_valid,
    rpl_rei_thread,
    rpl_rei_rob,
    rpl_rei_lq,
    rpl_rei_epoch,
    rpl_rei_va,
    rpl_rei_size,
    rpl_rei_signed,
    rpl_rei_split,
    agu_rei_ready,
    rpl_credit,
    flush_valid,
    flush_thread,
    flush_rob,
    dis_viol_valid,
    dis_viol_thread,
    dis_viol_rob,
    dis_viol_pc,
    kill_valid,
    kill_rob,
    viol_valid,
    viol_thread,
    viol_rob,
    viol_pc
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam E = LK_RPL_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam CW = LK_RPL_IDX_W + 1;
  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam X_CYCLES = 4;  // re-issues in flight, cycles c-3 to c
  localparam SOLO_CYCLES = 7;  // sibling ran alone, cycles c-6 to c
  localparam SOLO_MARGIN = 10;
  localparam MAX_REPORTS = 40;

  input logic clk;
  input logic rst_n;
  input logic [1:0] thr_active;
  input logic [1:0] ins_valid_s4;
  input logic [1:0] ins_thread_s4;
  input logic [15:0] ins_rob_s4;
  input logic [2*IW-1:0] ins_lq_s4;
  input logic [1:0] ins_epoch_s4;
  input logic [5:0] ins_reason_s4;
  input logic [15:0] ins_event_s4;
  input logic [2*LK_VA_W-1:0] ins_va_s4;
  input logic [3:0] ins_size_s4;
  input logic [1:0] ins_signed_s4;
  input logic [1:0] ins_split_s4;
  input logic [1:0] rpl_park_valid;
  input logic [2*IW-1:0] rpl_park_lq;
  input logic [1:0] rpl_park_epoch;
  input logic [5:0] rpl_park_reason;
  input logic [15:0] rpl_park_event;
  input logic [1:0] tlb_walk_done;
  input logic [1:0] dc_mshr_free;
  input logic [2*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input logic sq_wake_std_valid;
  input logic sq_wake_std_thread;
  input logic [7:0] sq_wake_std_rob;
  input logic sq_wake_drain_valid;
  input logic sq_wake_drain_thread;
  input logic [7:0] sq_wake_drain_rob;
  input logic [Q-1:0] dis_probe_done;
  input logic [LQ_ENTRIES-1:0] lq_epoch;
  input logic [1:0] rpl_rei_valid;
  input logic [1:0] rpl_rei_thread;
  input logic [15:0] rpl_rei_rob;
  input logic [2*IW-1:0] rpl_rei_lq;
  input logic [1:0] rpl_rei_epoch;
  input logic [2*LK_VA_W-1:0] rpl_rei_va;
  input logic [3:0] rpl_rei_size;
  input logic [1:0] rpl_rei_signed;
  input logic [1:0] rpl_rei_split;
  input logic [1:0] agu_rei_ready;
  input logic [2*CW-1:0] rpl_credit;
  input logic flush_valid;
  input logic flush_thread;
  input logic [7:0] flush_rob;
  input logic dis_viol_valid;
  input logic dis_viol_thread;
  input logic [7:0] dis_viol_rob;
  input logic [LK_PC_W-1:0] dis_viol_pc;
  input logic [1:0] kill_valid;
  input logic [15:0] kill_rob;
  input logic viol_valid;
  input logic viol_thread;
  input logic [7:0] viol_rob;
  input logic [LK_PC_W-1:0] viol_pc;

  // HELPERS
  function automatic bit older(input bit [7:0] a, input bit [7:0] b);
    return 8'(b - a) >= 8'd1 && 8'(b - a) <= 8'd127;
  endfunction

  function automatic bit at_or_after(input bit [7:0] rob, input bit [7:0] from);
    return 8'(rob - from) < 8'd128;
  endfunction

  function automatic bit is_wait(input bit [2:0] reason);
    return reason == LK_RPL_STDATA || reason == LK_RPL_PARTIAL || reason == LK_RPL_ATOMIC;
  endfunction

  typedef struct {
    bit valid;
    bit woken;
    bit issuing;
    bit thread;
    bit [7:0] rob;
    int lq;
    bit epoch;
    bit [2:0] reason;
    bit [7:0] event_id;
    bit [LK_VA_W-1:0] va;
    bit [1:0] size;
    bit sign;
    bit split;
  } entry_t;

  // STATE
  entry_t entry[E];
  bit rei_valid[2];
  int rei_entry[2];
  int credit[2];
  // The note gives no reset value for the round robin, and we start at thread 0.
  bit rr;
  bit above[2];
  int wait_count[2];  // waits counted for rule 3, from the cycle before
  int taken_hist[2][X_CYCLES];  // re-issues taken, [0] is the last cycle
  int split_hist[2][X_CYCLES];
  bit inactive_hist[2][SOLO_CYCLES];  // [0] is the last cycle
  bit mshr_free_q[2];  // events of the cycle before, for inserts
  bit walk_done_q[2];
  bit std_valid_q;
  bit std_thread_q;
  bit [7:0] std_rob_q;
  bit drain_valid_q;
  bit drain_thread_q;
  bit [7:0] drain_rob_q;
  bit [Q-1:0] probe_done_q;
  // The same two cycles back. A split inserts from its upper half, two cycles
  // after its lower half's stage 3.
  bit mshr_free_q2[2];
  bit walk_done_q2[2];
  bit std_valid_q2;
  bit std_thread_q2;
  bit [7:0] std_rob_q2;
  bit drain_valid_q2;
  bit drain_thread_q2;
  bit [7:0] drain_rob_q2;
  bit [Q-1:0] probe_done_q2;

  longint cycle = 0;
  int reports = 0;
  int mismatches = 0;
  int seen_parks = 0;
  int seen_inserts = 0;
  int seen_reissues = 0;
  int seen_above = 0;
  int seen_kills = 0;
  int seen_both_ready = 0;
  string credit_note[2];

  function automatic void mismatch(input string what);
    mismatches++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $error("rpl_ref cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic clear_state();
    for (int i = 0; i < E; i++) begin
      entry[i].valid   = 0;
      entry[i].woken   = 0;
      entry[i].issuing = 0;
    end
    for (int t = 0; t < 2; t++) begin
      rei_valid[t] = 0;
      credit[t] = 0;
      above[t] = 0;
      wait_count[t] = 0;
      mshr_free_q[t] = 0;
      walk_done_q[t] = 0;
      mshr_free_q2[t] = 0;
      walk_done_q2[t] = 0;
      for (int k = 0; k < X_CYCLES; k++) taken_hist[t][k] = 0;
      for (int k = 0; k < X_CYCLES; k++) split_hist[t][k] = 0;
      for (int k = 0; k < SOLO_CYCLES; k++) inactive_hist[t][k] = 1;
    end
    rr = 0;
    std_valid_q = 0;
    drain_valid_q = 0;
    probe_done_q = '0;
    std_valid_q2 = 0;
    drain_valid_q2 = 0;
    probe_done_q2 = '0;
  endtask

  // The oldest ready entry of a thread, skipping one entry.
  function automatic int oldest_ready(input bit t, input int skip);
    int best = -1;
    for (int i = 0; i < E; i++) begin
      if (i != skip && entry[i].valid && entry[i].woken && !entry[i].issuing &&
          entry[i].thread == t && (best < 0 || older(
              entry[i].rob, entry[best].rob
          )))
        best = i;
    end
    return best;
  endfunction

  // ONE CYCLE
  task automatic step();
    bit exp_kill[2];
    bit [7:0] exp_kill_rob[2];
    bit killed_entry[E];
    bit stale_entry[E];
    bit ins_killed[2];
    bit ins_park[2];
    bit ins_take[2];
    int ins_slot[2];
    bit taken[2];
    int taken_count[2];
    int split_count[2];
    int held_start[2];
    int ins_would[2];
    int waits_given[2];
    int counted[2];
    int in_flight[2];
    bit loads[2];
    int pick[2];
    bit ready_thread[2];
    int credit_next[2];
    bit wake[E];

    // FLUSH
    for (int t = 0; t < 2; t++) begin
      bit by_flush = flush_valid && flush_thread == t;
      bit by_viol = dis_viol_valid && dis_viol_thread == t;
      exp_kill[t] = by_flush || by_viol;
      if (by_flush && by_viol)
        exp_kill_rob[t] = older(dis_viol_rob, flush_rob) ? dis_viol_rob : flush_rob;
      else exp_kill_rob[t] = by_flush ? flush_rob : dis_viol_rob;
      if (kill_valid[t] !== exp_kill[t])
        mismatch($sformatf("kill_valid[%0d] %b, expected %b", t, kill_valid[t], exp_kill[t]));
      else if (exp_kill[t] && kill_rob[t*8+:8] !== exp_kill_rob[t])
        mismatch($sformatf("kill_rob[%0d] %h, expected %h", t, kill_rob[t*8+:8], exp_kill_rob[t]));
      if (exp_kill[t]) seen_kills++;
    end
    if (viol_valid !== dis_viol_valid)
      mismatch($sformatf("viol_valid %b, expected %b", viol_valid, dis_viol_valid));
    else if (dis_viol_valid &&
             (viol_thread !== dis_viol_thread || viol_rob !== dis_viol_rob || viol_pc !== dis_viol_pc))
      mismatch("viol fields differ from dis_viol");

    // REGISTER OUTPUTS
    for (int t = 0; t < 2; t++)
      if (rpl_credit[t*CW+:CW] !== CW'(credit[t]))
        mismatch($sformatf(
                 "rpl_credit[%0d] %0d, expected %0d (%s)",
                 t,
                 rpl_credit[t*CW+:CW],
                 credit[t],
                 credit_note[t]
                 ));
    for (int p = 0; p < 2; p++) begin
      if (rpl_rei_valid[p] !== rei_valid[p])
        mismatch($sformatf("rpl_rei_valid[%0d] %b, expected %b", p, rpl_rei_valid[p], rei_valid[p]
                 ));
      else if (rei_valid[p]) begin
        entry_t x = entry[rei_entry[p]];
        if (rpl_rei_thread[p] !== x.thread || rpl_rei_rob[p*8+:8] !== x.rob ||
            rpl_rei_lq[p*IW+:IW] !== IW'(x.lq) || rpl_rei_epoch[p] !== x.epoch ||
            rpl_rei_va[p*LK_VA_W+:LK_VA_W] !== x.va || rpl_rei_size[p*2+:2] !== x.size ||
            rpl_rei_signed[p] !== x.sign || rpl_rei_split[p] !== x.split)
          mismatch($sformatf(
                   "re-issue %0d: t%0d rob %h lq %0d, expected t%0d rob %h lq %0d",
                   p,
                   rpl_rei_thread[p],
                   rpl_rei_rob[p*8+:8],
                   rpl_rei_lq[p*IW+:IW],
                   x.thread,
                   x.rob,
                   x.lq
                   ));
      end
    end

    // DROPS OF THE CYCLE
    for (int t = 0; t < 2; t++) held_start[t] = 0;
    for (int i = 0; i < E; i++) begin
      killed_entry[i] = entry[i].valid && exp_kill[entry[i].thread] &&
          at_or_after(entry[i].rob, exp_kill_rob[entry[i].thread]);
      stale_entry[i] = entry[i].valid && lq_epoch[entry[i].lq] !== entry[i].epoch;
      if (entry[i].valid && is_wait(entry[i].reason)) held_start[entry[i].thread]++;
    end

    // INSERT AND PARK
    // Rules 3 and 4 ignore the kill, and rule 1 then drops the load.
    for (int t = 0; t < 2; t++) begin
      ins_would[t]   = 0;
      waits_given[t] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      bit t = ins_thread_s4[p];
      bit [2:0] reason = ins_reason_s4[p*3+:3];
      ins_park[p]   = 0;
      ins_take[p]   = 0;
      ins_killed[p] = 0;
      ins_slot[p]   = -1;
      if (ins_valid_s4[p]) begin
        ins_killed[p] = exp_kill[t] && at_or_after(ins_rob_s4[p*8+:8], exp_kill_rob[t]);
        if (reason == LK_RPL_MISS) ins_park[p] = 1;
        else if (is_wait(reason) && (wait_count[t] + waits_given[t] >= LK_RPL_WAIT_MAX || above[t]))
          ins_park[p] = 1;
        else begin
          ins_take[p] = 1;
          ins_would[t]++;
          if (is_wait(reason)) waits_given[t]++;
        end
      end
      if (rpl_park_valid[p] !== (ins_park[p] && !ins_killed[p]))
        mismatch($sformatf(
                 "rpl_park_valid[%0d] %b, expected %b (reason %0d, waits %0d)",
                 p,
                 rpl_park_valid[p],
                 ins_park[p] && !ins_killed[p],
                 reason,
                 wait_count[t] + waits_given[t]
                 ));
      else if (rpl_park_valid[p] &&
               (rpl_park_lq[p*IW+:IW] !== ins_lq_s4[p*IW+:IW] ||
                rpl_park_epoch[p] !== ins_epoch_s4[p] || rpl_park_reason[p*3+:3] !== reason ||
                rpl_park_event[p*8+:8] !== ins_event_s4[p*8+:8]))
        mismatch($sformatf("park fields on pipe %0d", p));
      if (ins_park[p] && !ins_killed[p]) seen_parks++;
    end

    // RE-ISSUE TRANSFERS
    for (int t = 0; t < 2; t++) taken_count[t] = 0;
    for (int t = 0; t < 2; t++) split_count[t] = 0;
    for (int p = 0; p < 2; p++) begin
      taken[p] = rei_valid[p] && agu_rei_ready[p] === 1'b1;
      if (taken[p]) begin
        taken_count[entry[rei_entry[p]].thread]++;
        if (entry[rei_entry[p]].split) split_count[entry[rei_entry[p]].thread]++;
        seen_reissues++;
      end
    end

    // REGISTER LOADS
    // A register loads when it is empty, taken or stale. A killed load that
    // is not taken clears its register, which loads in the next cycle. The
    // note leaves a killed load that is taken open, and we let it load,
    // because the pipe took the load and applies the kill itself.
    for (int p = 0; p < 2; p++) begin
      loads[p] = !rei_valid[p] || taken[p] || stale_entry[rei_entry[p]];
      if (rei_valid[p] && killed_entry[rei_entry[p]] && !taken[p]) loads[p] = 0;
      pick[p] = -1;
    end
    for (int t = 0; t < 2; t++) ready_thread[t] = oldest_ready(t, -1) >= 0;
    if (ready_thread[0] && ready_thread[1] && (loads[0] || loads[1])) begin
      seen_both_ready++;
      if (loads[0] && loads[1]) begin
        pick[0] = oldest_ready(rr, -1);
        pick[1] = oldest_ready(!rr, -1);
      end else begin
        pick[loads[0]?0 : 1] = oldest_ready(rr, -1);
      end
      rr = !rr;
    end else if (ready_thread[0] || ready_thread[1]) begin
      bit t = ready_thread[1];
      int first = oldest_ready(t, -1);
      if (loads[0]) begin
        pick[0] = first;
        if (loads[1]) pick[1] = oldest_ready(t, first);
      end else if (loads[1]) pick[1] = first;
    end

    // WAKE EVENTS
    // An entry inserted in this cycle also sees the events of the cycle
    // before, and a split insert those of the cycle before that. Probe slots
    // are named by the low SLOT_W bits of the event.
    for (int i = 0; i < E; i++) begin
      wake[i] = 0;
      if (entry[i].valid && !entry[i].woken) begin
        bit t = entry[i].thread;
        case (entry[i].reason)
          LK_RPL_TLB: wake[i] = tlb_walk_done[t];
          LK_RPL_MSHR: wake[i] = dc_mshr_count[t*LK_MSHR_IDX_W+:LK_MSHR_IDX_W] == 0;
          LK_RPL_STDATA:
          wake[i] = sq_wake_std_valid && sq_wake_std_thread == t && sq_wake_std_rob == entry[i].event_id;
          LK_RPL_PARTIAL, LK_RPL_ATOMIC:
          wake[i] = sq_wake_drain_valid && sq_wake_drain_thread == t &&
              at_or_after(sq_wake_drain_rob, entry[i].event_id);
          LK_RPL_PROBE: wake[i] = dis_probe_done[entry[i].event_id[SLOT_W-1:0]];
          default: wake[i] = 1;
        endcase
        if (above[t] && is_wait(entry[i].reason)) wake[i] = 1;
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (dc_mshr_free[t]) begin
        int best = -1;
        for (int i = 0; i < E; i++) begin
          if (entry[i].valid && !entry[i].woken && entry[i].thread == t &&
              entry[i].reason == LK_RPL_MSHR && (best < 0 || older(
                  entry[i].rob, entry[best].rob
              )))
            best = i;
        end
        if (best >= 0) wake[best] = 1;
      end
    end

    // CREDITS
    for (int t = 0; t < 2; t++) begin
      counted[t] = -taken_count[t] + ins_would[t];
      for (int i = 0; i < E; i++) if (entry[i].valid && entry[i].thread == t) counted[t]++;
      in_flight[t] = taken_count[t];
      for (int k = 0; k < X_CYCLES - 1; k++) in_flight[t] += taken_hist[t][k];
      in_flight[t] += split_hist[t][X_CYCLES-1];
    end
    for (int t = 0; t < 2; t++) begin
      int s = 1 - t;
      int bound;
      bit solo = !thr_active[t];
      for (int k = 0; k < SOLO_CYCLES - 1; k++) solo |= inactive_hist[t][k];
      // An idle sibling can still allocate in this cycle and have one load
      // accepted on each pipe in the next, under its credit register.
      if (!thr_active[s]) bound = credit[s] < LK_LD_PIPES ? credit[s] : LK_LD_PIPES;
      else if (solo) bound = counted[s] + SOLO_MARGIN;
      else
        bound = counted[s] + in_flight[s] > LK_RPL_SHARED_MAX ? counted[s] + in_flight[s] :
          LK_RPL_SHARED_MAX;
      credit_next[t] = E - counted[t] - bound;
      if (credit_next[t] < 0) credit_next[t] = 0;
    end

    // UPDATE
    for (int p = 0; p < 2; p++) begin
      if (taken[p]) entry[rei_entry[p]].valid = 0;
      if (rei_valid[p] && (taken[p] || killed_entry[rei_entry[p]] || stale_entry[rei_entry[p]]))
        rei_valid[p] = 0;
    end
    for (int i = 0; i < E; i++) begin
      if (killed_entry[i] || stale_entry[i]) entry[i].valid = 0;
      if (wake[i]) entry[i].woken = 1;
    end
    for (int p = 0; p < 2; p++) begin
      if (pick[p] >= 0 && entry[pick[p]].valid) begin
        rei_valid[p] = 1;
        rei_entry[p] = pick[p];
        entry[pick[p]].issuing = 1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (ins_take[p] && !ins_killed[p]) begin
        bit t = ins_thread_s4[p];
        bit [2:0] reason = ins_reason_s4[p*3+:3];
        for (int i = 0; i < E && ins_slot[p] < 0; i++)
        if (!entry[i].valid && !(p == 1 && ins_slot[0] == i)) ins_slot[p] = i;
        if (ins_slot[p] < 0) mismatch($sformatf("insert of pipe %0d finds no free entry", p));
        else begin
          entry_t x;
          x.valid = 1;
          x.issuing = 0;
          x.thread = t;
          x.rob = ins_rob_s4[p*8+:8];
          x.lq = ins_lq_s4[p*IW+:IW];
          x.epoch = ins_epoch_s4[p];
          x.reason = reason;
          x.event_id = ins_event_s4[p*8+:8];
          x.va = ins_va_s4[p*LK_VA_W+:LK_VA_W];
          x.size = ins_size_s4[p*2+:2];
          x.sign = ins_signed_s4[p];
          x.split = ins_split_s4[p];
          case (reason)
            LK_RPL_TLB:
            x.woken = tlb_walk_done[t] || walk_done_q[t] || (x.split && walk_done_q2[t]);
            // A free of the cycle wakes both the oldest held waiter and the
            // new insert, which could not see it in its stage 3.
            LK_RPL_MSHR:
            x.woken = dc_mshr_free[t] || mshr_free_q[t] || (x.split && mshr_free_q2[t]) ||
                dc_mshr_count[t*LK_MSHR_IDX_W+:LK_MSHR_IDX_W] == 0;
            LK_RPL_STDATA:
            x.woken = (sq_wake_std_valid && sq_wake_std_thread == t &&
                       sq_wake_std_rob == x.event_id) ||
                (std_valid_q && std_thread_q == t && std_rob_q == x.event_id) ||
                (x.split && std_valid_q2 && std_thread_q2 == t && std_rob_q2 == x.event_id);
            LK_RPL_PARTIAL, LK_RPL_ATOMIC:
            x.woken = (sq_wake_drain_valid && sq_wake_drain_thread == t &&
                       at_or_after(sq_wake_drain_rob, x.event_id)) ||
                (drain_valid_q && drain_thread_q == t && at_or_after(drain_rob_q, x.event_id)) ||
                (x.split && drain_valid_q2 && drain_thread_q2 == t &&
                 at_or_after(drain_rob_q2, x.event_id));
            LK_RPL_PROBE:
            x.woken = dis_probe_done[x.event_id[SLOT_W-1:0]] || probe_done_q[x.event_id[SLOT_W-1:0]] ||
                (x.split && probe_done_q2[x.event_id[SLOT_W-1:0]]);
            default: x.woken = 1;
          endcase
          entry[ins_slot[p]] = x;
          seen_inserts++;
        end
      end
    end

    for (int t = 0; t < 2; t++) begin
      int s = 1 - t;
      wait_count[t] = held_start[t] + waits_given[t];
      for (int k = X_CYCLES - 1; k > 0; k--) taken_hist[t][k] = taken_hist[t][k-1];
      taken_hist[t][0] = taken_count[t];
      for (int k = X_CYCLES - 1; k > 0; k--) split_hist[t][k] = split_hist[t][k-1];
      split_hist[t][0] = split_count[t];
      for (int k = SOLO_CYCLES - 1; k > 0; k--) inactive_hist[t][k] = inactive_hist[t][k-1];
      inactive_hist[t][0] = !thr_active[t];
      mshr_free_q2[t] = mshr_free_q[t];
      walk_done_q2[t] = walk_done_q[t];
      mshr_free_q[t] = dc_mshr_free[t];
      walk_done_q[t] = tlb_walk_done[t];
      above[t] = thr_active[s] && counted[t] + in_flight[t] > LK_RPL_SHARED_MAX;
      if (above[t]) seen_above++;
    end
    std_valid_q2 = std_valid_q;
    std_thread_q2 = std_thread_q;
    std_rob_q2 = std_rob_q;
    drain_valid_q2 = drain_valid_q;
    drain_thread_q2 = drain_thread_q;
    drain_rob_q2 = drain_rob_q;
    probe_done_q2 = probe_done_q;
    std_valid_q = sq_wake_std_valid;
    std_thread_q = sq_wake_std_thread;
    std_rob_q = sq_wake_std_rob;
    drain_valid_q = sq_wake_drain_valid;
    drain_thread_q = sq_wake_drain_thread;
    drain_rob_q = sq_wake_drain_rob;
    probe_done_q = dis_probe_done;
    // A thread above its cap gets no credit, whatever the formula gives.
    for (int t = 0; t < 2; t++) begin
      credit[t] = above[t] ? 0 : credit_next[t];
      credit_note[t] = $sformatf(
          "above %b, counted %0d/%0d, in flight %0d/%0d, active %b",
          above[t],
          counted[t],
          counted[1-t],
          in_flight[t],
          in_flight[1-t],
          thr_active
      );
    end
  endtask

  always @(negedge clk) begin
    #1;
    if (rst_n !== 1'b1) clear_state();
    else begin
      step();
      cycle++;
    end
  end

  final begin
    if (mismatches > 0) $error("rpl_ref: %0d mismatches with the reference model", mismatches);
    else $display("rpl_ref: %0d cycles without a mismatch", cycle);
    $display(
        "rpl_ref: %0d inserts, %0d parks, %0d re-issues, %0d kills, %0d cycles above a cap, %0d shared picks",
        seen_inserts, seen_parks, seen_reissues, seen_kills, seen_above, seen_both_ready);
  end

endmodule

bind lk_rpl rpl_ref #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_rpl_ref (.*);

package rpl_model_pkg;

  localparam int ENTRIES = 16;
  localparam int SHARED_MAX = 8;
  localparam int WAIT_MAX = 4;
  localparam int WIDE_CYCLES = 6;
  localparam int TAKE_CYCLES = 3;
  localparam int SPLIT_TAKE_CYCLES = 4;  // a split inserts from its upper half, one cycle later
  localparam int PROBE_SLOTS = 8;
  localparam int PIPE_CLAIMS = 10;  // loads in stages 1 to 4 of both pipes, and two inserts
  localparam int IDLE_CLAIMS = 2;  // loads of an idle thread accepted in the next cycle, one a pipe

  localparam bit [2:0] R_BANK = 0;
  localparam bit [2:0] R_TLB = 1;
  localparam bit [2:0] R_MSHR = 2;
  localparam bit [2:0] R_STDATA = 3;
  localparam bit [2:0] R_PARTIAL = 4;
  localparam bit [2:0] R_ATOMIC = 5;
  localparam bit [2:0] R_MISS = 6;
  localparam bit [2:0] R_PROBE = 7;

  typedef struct {
    bit valid;
    bit thread;
    bit [7:0] rob;
    int lq;
    bit epoch;
    bit [2:0] reason;
    bit [7:0] event_id;
    bit [47:0] va;
    bit [1:0] size;
    bit sign;
    bit split;
  } load_t;

  typedef struct {
    bit valid;
    bit woken;
    bit issuing;
    load_t load;
  } entry_t;

  typedef struct {
    bit valid;
    int entry;
    load_t load;
  } rei_t;

  // One cycle of inputs.
  typedef struct {
    bit [1:0] active;
    load_t ins[2];
    bit [1:0] walk_done;
    bit [1:0] mshr_free;
    int mshr_count[2];
    bit std_valid;
    bit std_thread;
    bit [7:0] std_rob;
    bit drain_valid;
    bit drain_thread;
    bit [7:0] drain_rob;
    bit [PROBE_SLOTS-1:0] probe_done;
    bit [1:0] rei_ready;
    bit flush_valid;
    bit flush_thread;
    bit [7:0] flush_rob;
    bit viol_valid;
    bit viol_thread;
    bit [7:0] viol_rob;
  } in_t;

  // Outcome of an insert request.
  typedef enum {
    INS_NONE,
    INS_DROP,
    INS_PARK,
    INS_TAKEN,
    INS_LOST
  } ins_result_t;

  function automatic bit at_or_after(bit [7:0] rob, bit [7:0] from);
    bit [7:0] distance = rob - from;
    return distance < 128;
  endfunction

  function automatic bit older(bit [7:0] a, bit [7:0] b);
    return a != b && at_or_after(b, a);
  endfunction

  function automatic bit is_wait(bit [2:0] reason);
    return reason == R_STDATA || reason == R_PARTIAL || reason == R_ATOMIC;
  endfunction

  class rpl_model;
    entry_t ent[ENTRIES];
    rei_t rei[2];
    bit rr;
    int credit[2];
    bit over_cap[2];
    // Waits held at the start of the last cycle plus the waits it claimed,
    // against which this cycle's waits are capped.
    int wait_counted[2];
    int wait_counted_next[2];
    bit cap16_history[2][$];  // per thread, most recent last
    int take_history[2][$];  // re-issues taken per thread in earlier cycles
    int split_history[2][$];  // split re-issues among them, one cycle further back
    int takes_now[2];
    int split_takes_now[2];
    in_t prev;  // events of the previous cycle
    in_t prev2;  // and of the cycle before it, for split inserts

    // Results of the last evaluate()
    bit [1:0] kill_valid;
    bit [7:0] kill_rob[2];
    bit [1:0] park_valid;
    ins_result_t ins_result[2];
    bit [1:0] take;
    load_t taken[2];

    entry_t ent_next[ENTRIES];
    rei_t rei_next[2];
    bit rr_next;
    int credit_next[2];
    bit over_cap_next[2];
    bit cap16_now[2];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (ent[i]) ent[i] = '{default: 0};
      foreach (rei[i]) rei[i] = '{default: 0};
      rr = 0;
      credit = '{0, 0};
      over_cap = '{0, 0};
      wait_counted = '{0, 0};
      prev = '{default: 0};
      prev.mshr_count = '{1, 1};
      prev2 = prev;
      for (int t = 0; t < 2; t++) begin
        cap16_history[t].delete();
        repeat (WIDE_CYCLES) cap16_history[t].push_back(1);
        take_history[t].delete();
        repeat (TAKE_CYCLES) take_history[t].push_back(0);
        split_history[t].delete();
        repeat (SPLIT_TAKE_CYCLES) split_history[t].push_back(0);
      end
    endfunction

    function int occupancy(bit thread, entry_t e[ENTRIES]);
      int count = 0;
      foreach (e[i]) if (e[i].valid && e[i].load.thread == thread) count++;
      return count;
    endfunction

    function bit killed(bit thread, bit [7:0] rob);
      return kill_valid[thread] && at_or_after(rob, kill_rob[thread]);
    endfunction

    function bit event_match(load_t l, in_t x);
      case (l.reason)
        R_BANK: return 1;
        R_TLB: return x.walk_done[l.thread];
        R_STDATA: return x.std_valid && x.std_thread == l.thread && x.std_rob == l.event_id;
        R_PARTIAL, R_ATOMIC:
        return x.drain_valid && x.drain_thread == l.thread && at_or_after(x.drain_rob, l.event_id);
        R_PROBE: return x.probe_done[l.event_id[$clog2(PROBE_SLOTS)-1:0]];
        default: return 0;
      endcase
    endfunction

    // Oldest by ROB id among entries of one thread in a set, -1 if none.
    function int oldest(bit thread, bit set[ENTRIES]);
      int best = -1;
      for (int i = 0; i < ENTRIES; i++) begin
        if (set[i] && ent[i].load.thread == thread) begin
          if (best < 0 || older(ent[i].load.rob, ent[best].load.rob)) best = i;
        end
      end
      return best;
    endfunction

    function void evaluate(in_t x, bit [127:0] lq_epoch);
      bit drop[ENTRIES];
      bit stale[ENTRIES];
      int waits[2];
      int claims[2];
      int free_list[$];
      bit ready[ENTRIES];
      bit rest[ENTRIES];
      int first[2], second[2];
      bit reg_free[2];
      int pick[2];
      int counted[2];
      bit both;

      // FLUSH MERGE
      for (int t = 0; t < 2; t++) begin
        bit core = x.flush_valid && x.flush_thread == t;
        bit viol = x.viol_valid && x.viol_thread == t;
        kill_valid[t] = core || viol;
        if (core && viol) kill_rob[t] = at_or_after(x.viol_rob, x.flush_rob) ? x.flush_rob : x.viol_rob;
        else if (core) kill_rob[t] = x.flush_rob;
        else kill_rob[t] = x.viol_rob;
      end

      // DROPS
      foreach (ent[i]) begin
        stale[i] = ent[i].valid && lq_epoch[ent[i].load.lq] != ent[i].load.epoch;
        drop[i] = stale[i] || (ent[i].valid && killed(ent[i].load.thread, ent[i].load.rob));
      end

      // INSERT OR PARK
      // A load claims an entry by the rules without the kill. A killed claim
      // still counts in the wait cap and uses up its free entry, which stays
      // free.
      claims = '{0, 0};
      waits = wait_counted;
      wait_counted_next = '{0, 0};
      foreach (ent[i]) if (ent[i].valid && is_wait(ent[i].load.reason)) wait_counted_next[ent[i].load.thread]++;
      foreach (ent[i]) if (!ent[i].valid) free_list.push_back(i);
      ent_next = ent;
      park_valid = 0;
      for (int p = 0; p < 2; p++) begin
        load_t l = x.ins[p];
        bit claim;
        ins_result[p] = INS_NONE;
        if (!l.valid) continue;
        claim = l.reason != R_MISS &&
            !(is_wait(l.reason) && (waits[l.thread] >= WAIT_MAX || over_cap[l.thread]));
        if (claim) begin
          claims[l.thread]++;
          if (is_wait(l.reason)) begin
            waits[l.thread]++;
            wait_counted_next[l.thread]++;
          end
        end
        if (claim && free_list.size() == 0) ins_result[p] = INS_LOST;
        else if (killed(l.thread, l.rob)) begin
          ins_result[p] = INS_DROP;
          if (claim) void'(free_list.pop_front());
        end else if (!claim) ins_result[p] = INS_PARK;
        else begin
          int slot = free_list.pop_front();
          bit woken;
          ins_result[p] = INS_TAKEN;
          // A split inserts two cycles after its lower half's stage 3.
          if (l.reason == R_MSHR)
            woken = x.mshr_free[l.thread] || prev.mshr_free[l.thread] ||
                (l.split && prev2.mshr_free[l.thread]) || x.mshr_count[l.thread] == 0;
          else
            woken = event_match(l, x) || event_match(l, prev) || (l.split && event_match(l, prev2));
          ent_next[slot] = '{valid: 1, woken: woken, issuing: 0, load: l};
        end
        park_valid[p] = ins_result[p] == INS_PARK;
      end

      // WAKE
      for (int t = 0; t < 2; t++) begin
        bit waiting[ENTRIES];
        int w;
        foreach (ent[i]) waiting[i] = ent[i].valid && !ent[i].woken && ent[i].load.reason == R_MSHR;
        w = oldest(t, waiting);
        if (w >= 0 && x.mshr_free[t]) ent_next[w].woken = 1;
      end
      foreach (ent[i]) begin
        if (!ent[i].valid) continue;
        if (ent[i].load.reason == R_MSHR) begin
          if (x.mshr_count[ent[i].load.thread] == 0) ent_next[i].woken = 1;
        end else if (is_wait(ent[i].load.reason) && over_cap[ent[i].load.thread])
          ent_next[i].woken = 1;
        else if (event_match(ent[i].load, x)) ent_next[i].woken = 1;
      end

      // RE-ISSUE
      for (int p = 0; p < 2; p++) begin
        take[p] = rei[p].valid && x.rei_ready[p];
        taken[p] = rei[p].load;
        reg_free[p] = !rei[p].valid || take[p] || stale[rei[p].entry];
      end
      foreach (ent[i]) ready[i] = ent[i].valid && ent[i].woken && !ent[i].issuing;
      for (int t = 0; t < 2; t++) first[t] = oldest(t, ready);
      rest = ready;
      for (int t = 0; t < 2; t++) if (first[t] >= 0) rest[first[t]] = 0;
      for (int t = 0; t < 2; t++) second[t] = oldest(t, rest);
      both = first[0] >= 0 && first[1] >= 0;
      pick = '{-1, -1};
      if (both) begin
        if (reg_free[0] && reg_free[1]) begin
          pick[0] = first[rr];
          pick[1] = first[!rr];
        end else if (reg_free[0]) pick[0] = first[rr];
        else if (reg_free[1]) pick[1] = first[rr];
      end else begin
        int lone = first[0] >= 0 ? 0 : 1;
        if (reg_free[0] && reg_free[1]) begin
          pick[0] = first[lone];
          pick[1] = second[lone];
        end else if (reg_free[0]) pick[0] = first[lone];
        else if (reg_free[1]) pick[1] = first[lone];
      end
      rr_next = (both && (reg_free[0] || reg_free[1])) ? !rr : rr;
      rei_next = rei;
      for (int p = 0; p < 2; p++) begin
        // A killed load leaves its register empty for one cycle.
        if (!reg_free[p]) begin
          if (drop[rei[p].entry]) rei_next[p] = '{default: 0};
          continue;
        end
        rei_next[p] = '{default: 0};
        if (pick[p] >= 0) begin
          ent_next[pick[p]].issuing = 1;
          if (!drop[pick[p]]) rei_next[p] = '{valid: 1, entry: pick[p], load: ent[pick[p]].load};
        end
      end

      // LEAVE
      foreach (ent[i]) begin
        bit leaves = drop[i] || (take[0] && rei[0].entry == i) || (take[1] && rei[1].entry == i);
        if (ent[i].valid && leaves) ent_next[i].valid = 0;
      end

      // CREDITS
      takes_now = '{0, 0};
      split_takes_now = '{0, 0};
      for (int p = 0; p < 2; p++) if (take[p]) takes_now[rei[p].load.thread]++;
      for (int p = 0; p < 2; p++) if (take[p] && rei[p].load.split) split_takes_now[rei[p].load.thread]++;
      for (int t = 0; t < 2; t++) cap16_now[t] = !x.active[1-t];
      // The occupancy counted for the credits is the entries held at the start
      // of the cycle, less the re-issues taken, plus the claims.
      for (int t = 0; t < 2; t++) counted[t] = occupancy(t, ent) - takes_now[t] + claims[t];
      for (int t = 0; t < 2; t++) begin
        int s = 1 - t;
        int own = counted[t];
        int claim = counted[s] + takes_now[s];
        int bound;
        int room;
        bit sib_wide = cap16_now[s];
        for (int k = 0; k < cap16_history[s].size(); k++) sib_wide |= cap16_history[s][k];
        claim += take_sum(s);
        if (!x.active[s]) bound = credit[s] < IDLE_CLAIMS ? credit[s] : IDLE_CLAIMS;
        else if (sib_wide) bound = counted[s] + PIPE_CLAIMS;
        else bound = claim > SHARED_MAX ? claim : SHARED_MAX;
        room = ENTRIES - own - bound;
        over_cap_next[t] = x.active[s] && counted[t] + takes_now[t] + take_sum(t) > SHARED_MAX;
        credit_next[t] = room < 0 || over_cap_next[t] ? 0 : room;
      end
      prev_next = x;
    endfunction

    in_t prev_next;

    function void commit();
      ent = ent_next;
      rei = rei_next;
      rr = rr_next;
      credit = credit_next;
      over_cap = over_cap_next;
      wait_counted = wait_counted_next;
      prev2 = prev;
      prev = prev_next;
      for (int t = 0; t < 2; t++) begin
        cap16_history[t].push_back(cap16_now[t]);
        void'(cap16_history[t].pop_front());
        take_history[t].push_back(takes_now[t]);
        void'(take_history[t].pop_front());
        split_history[t].push_back(split_takes_now[t]);
        void'(split_history[t].pop_front());
      end
    endfunction

    // Re-issues of earlier cycles that can still insert
    function int take_sum(bit thread);
      int c = split_history[thread][0];
      for (int k = 0; k < take_history[thread].size(); k++) c += take_history[thread][k];
      return c;
    endfunction

    function int count(bit thread);
      return occupancy(thread, ent);
    endfunction

    function int wait_count(bit thread);
      int c = 0;
      foreach (ent[i]) if (ent[i].valid && ent[i].load.thread == thread && is_wait(ent[i].load.reason)) c++;
      return c;
    endfunction
  endclass

endpackage

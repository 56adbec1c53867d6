module tb;
  import rpl_model_pkg::*;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter RANDOM_CYCLES = 6000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam IW = LK_LQ_IDX_W;
  localparam HALF = LQ_ENTRIES / 2;
  localparam WATCHDOG = 200000;
  localparam EXCESS_BOUND = 14;  // cycles to full sibling credits, stated in the unit note

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] thr_active;
  logic [1:0] ins_valid_s4;
  logic [1:0] ins_thread_s4;
  logic [15:0] ins_rob_s4;
  logic [2*IW-1:0] ins_lq_s4;
  logic [1:0] ins_epoch_s4;
  logic [5:0] ins_reason_s4;
  logic [15:0] ins_event_s4;
  logic [95:0] ins_va_s4;
  logic [3:0] ins_size_s4;
  logic [1:0] ins_signed_s4;
  logic [1:0] ins_split_s4;
  wire [1:0] rpl_park_valid;
  wire [2*IW-1:0] rpl_park_lq;
  wire [1:0] rpl_park_epoch;
  wire [5:0] rpl_park_reason;
  wire [15:0] rpl_park_event;
  logic [1:0] tlb_walk_done;
  logic [1:0] dc_mshr_free;
  logic [7:0] dc_mshr_count;
  logic sq_wake_std_valid;
  logic sq_wake_std_thread;
  logic [7:0] sq_wake_std_rob;
  logic sq_wake_drain_valid;
  logic sq_wake_drain_thread;
  logic [7:0] sq_wake_drain_rob;
  logic [LK_PROBE_QUEUE-1:0] dis_probe_done;
  logic [LQ_ENTRIES-1:0] lq_epoch;
  wire [1:0] rpl_rei_valid;
  wire [1:0] rpl_rei_thread;
  wire [15:0] rpl_rei_rob;
  wire [2*IW-1:0] rpl_rei_lq;
  wire [1:0] rpl_rei_epoch;
  wire [95:0] rpl_rei_va;
  wire [3:0] rpl_rei_size;
  wire [1:0] rpl_rei_signed;
  wire [1:0] rpl_rei_split;
  logic [1:0] agu_rei_ready;
  wire [9:0] rpl_credit;
  logic flush_valid;
  logic flush_thread;
  logic [7:0] flush_rob;
  logic dis_viol_valid;
  logic dis_viol_thread;
  logic [7:0] dis_viol_rob;
  logic [47:0] dis_viol_pc;
  wire [1:0] kill_valid;
  wire [15:0] kill_rob;
  wire viol_valid;
  wire viol_thread;
  wire [7:0] viol_rob;
  wire [47:0] viol_pc;

  lk_rpl #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .thr_active          (thr_active),
      .ins_valid_s4        (ins_valid_s4),
      .ins_thread_s4       (ins_thread_s4),
      .ins_rob_s4          (ins_rob_s4),
      .ins_lq_s4           (ins_lq_s4),
      .ins_epoch_s4        (ins_epoch_s4),
      .ins_reason_s4       (ins_reason_s4),
      .ins_event_s4        (ins_event_s4),
      .ins_va_s4           (ins_va_s4),
      .ins_size_s4         (ins_size_s4),
      .ins_signed_s4       (ins_signed_s4),
      .ins_split_s4        (ins_split_s4),
      .rpl_park_valid      (rpl_park_valid),
      .rpl_park_lq         (rpl_park_lq),
      .rpl_park_epoch      (rpl_park_epoch),
      .rpl_park_reason     (rpl_park_reason),
      .rpl_park_event      (rpl_park_event),
      .tlb_walk_done       (tlb_walk_done),
      .dc_mshr_free        (dc_mshr_free),
      .dc_mshr_count       (dc_mshr_count),
      .sq_wake_std_valid   (sq_wake_std_valid),
      .sq_wake_std_thread  (sq_wake_std_thread),
      .sq_wake_std_rob     (sq_wake_std_rob),
      .sq_wake_drain_valid (sq_wake_drain_valid),
      .sq_wake_drain_thread(sq_wake_drain_thread),
      .sq_wake_drain_rob   (sq_wake_drain_rob),
      .dis_probe_done      (dis_probe_done),
      .lq_epoch            (lq_epoch),
      .rpl_rei_valid       (rpl_rei_valid),
      .rpl_rei_thread      (rpl_rei_thread),
      .rpl_rei_rob         (rpl_rei_rob),
      .rpl_rei_lq          (rpl_rei_lq),
      .rpl_rei_epoch       (rpl_rei_epoch),
      .rpl_rei_va          (rpl_rei_va),
      .rpl_rei_size        (rpl_rei_size),
      .rpl_rei_signed      (rpl_rei_signed),
      .rpl_rei_split       (rpl_rei_split),
      .agu_rei_ready       (agu_rei_ready),
      .rpl_credit          (rpl_credit),
      .flush_valid         (flush_valid),
      .flush_thread        (flush_thread),
      .flush_rob           (flush_rob),
      .dis_viol_valid      (dis_viol_valid),
      .dis_viol_thread     (dis_viol_thread),
      .dis_viol_rob        (dis_viol_rob),
      .dis_viol_pc         (dis_viol_pc),
      .kill_valid          (kill_valid),
      .kill_rob            (kill_rob),
      .viol_valid          (viol_valid),
      .viol_thread         (viol_thread),
      .viol_rob            (viol_rob),
      .viol_pc             (viol_pc)
  );

  // LOAD STATE OF THE ENVIRONMENT
  // Loads are named by their LQ entry. Thread 0 owns the lower half of the LQ.
  typedef enum {
    L_FREE,
    L_WAIT,
    L_FLIGHT,
    L_QUEUED,
    L_PARKED,
    L_WOKEN,
    L_DONE
  } lstate_t;

  lstate_t state[LQ_ENTRIES];
  bit [7:0] rob_of[LQ_ENTRIES];
  bit [47:0] va_of[LQ_ENTRIES];
  bit [1:0] size_of[LQ_ENTRIES];
  bit sign_of[LQ_ENTRIES];
  bit split_of[LQ_ENTRIES];
  bit held[LQ_ENTRIES];  // not to be issued yet
  bit fresh[LQ_ENTRIES];  // allocated in this cycle, held from the next
  int park_wait[LQ_ENTRIES];
  bit [2:0] last_reason[LQ_ENTRIES];  // of the load's last replay, with keep_reason
  bit [7:0] last_event[LQ_ENTRIES];
  bit replayed[LQ_ENTRIES];
  bit [LQ_ENTRIES-1:0] epoch_q;
  bit [7:0] next_rob[2];

  // Pipe stages S1 to S4 (index 0 to 3) of both pipes. A split load passes
  // as its lower half and, one cycle behind in the same pipe, its upper half,
  // which alone finishes or replays the load.
  bit stage_valid[2][4];
  int stage_lq[2][4];
  bit stage_upper[2][4];

  // KNOBS
  int max_live[2];
  int p_complete;  // percent of stage 4 passes that finish
  int reason_weight[8];
  int forced_reason[2];  // -1 for random
  int forced_complete[2];  // stage 4 passes finish (1) or replay (0), -1 for random
  bit [1:0] issue_pipes[2];  // pipes open to core issue, per thread
  bit [7:0] forced_event[2];
  int p_walk, p_mshr_free, p_mshr_zero, p_std, p_drain, p_probe;
  int p_flush, p_viol, p_rei_ready, p_unpark;
  int forced_flush;  // thread flushed in every cycle, -1 for none
  bit traffic_on;
  bit keep_reason;  // a load replays again with the reason and event of its last replay

  // OBSERVATIONS
  int max_count[2];
  int max_waits[2];
  int parks[2];
  int inserts[2];
  int reissues[2];
  int idle_issues[2];  // loads taken right after a cycle with the thread inactive
  int issued[2];  // core issues of the current cycle
  int errors;
  int cycle;
  bit [7:0] last_rei_rob[2];
  bit order_check;
  int order_errors;

  rpl_model model = new();
  in_t in_now;
  int credit_seen[2];
  int inflight_seen[2];

  function automatic bit thread_of(int lq);
    return lq >= HALF;
  endfunction

  function automatic int live_count(bit t);
    int c = 0;
    for (int lq = 0; lq < LQ_ENTRIES; lq++) if (state[lq] != L_FREE && thread_of(lq) == t) c++;
    return c;
  endfunction

  function automatic bit holds_entry(bit t);
    for (int lq = 0; lq < LQ_ENTRIES; lq++)
    if (state[lq] != L_FREE && !fresh[lq] && thread_of(lq) == t) return 1;
    return 0;
  endfunction

  // Loads allocated in the last cycle are held from this one.
  function automatic void settle_allocations();
    for (int lq = 0; lq < LQ_ENTRIES; lq++) fresh[lq] = 0;
  endfunction

  function automatic int oldest_live_rob(bit t, output bit found);
    bit [7:0] best;
    found = 0;
    for (int lq = 0; lq < LQ_ENTRIES; lq++) begin
      if (state[lq] != L_FREE && thread_of(lq) == t) begin
        if (!found || older(rob_of[lq], best)) best = rob_of[lq];
        found = 1;
      end
    end
    return best;
  endfunction

  // STAGE 4 OUTCOMES OF THE CURRENT CYCLE
  bit s4_replay[2];
  bit [2:0] s4_reason[2];
  bit [7:0] s4_event[2];

  function automatic bit lower_half(int p, int s);
    return stage_valid[p][s] && split_of[stage_lq[p][s]] && !stage_upper[p][s];
  endfunction

  // The pass of a stage that finishes or replays the load
  function automatic bit final_pass(int p, int s);
    return stage_valid[p][s] && !lower_half(p, s);
  endfunction

  // Loads in stages 1 to 3, and those in stage 4 that insert in this cycle. A
  // split counts once, by its lower half in stages 1 and 2 and by the half in
  // stage 3, as the pipe control counts it.
  function automatic int inflight(bit t);
    int c = 0;
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < 3; s++) begin
        if (stage_valid[p][s] && thread_of(stage_lq[p][s]) == t && (s == 2 || !stage_upper[p][s]))
          c++;
      end
      if (stage_valid[p][3] && s4_replay[p] && thread_of(stage_lq[p][3]) == t) c++;
    end
    return c;
  endfunction

  function automatic void free_load(int lq);
    state[lq] = L_FREE;
    held[lq] = 0;
    fresh[lq] = 0;
  endfunction

  // Allocate a load for thread t, returns its LQ entry or -1.
  function automatic int allocate(bit t);
    bit found;
    bit [7:0] oldest;
    int base = t ? HALF : 0;
    int start = $urandom_range(0, HALF - 1);
    oldest = oldest_live_rob(t, found);
    if (found && (next_rob[t] - oldest) >= 8'd100) return -1;
    for (int k = 0; k < HALF; k++) begin
      int lq = base + ((k + start) % HALF);
      if (state[lq] == L_FREE) begin
        state[lq] = L_WAIT;
        rob_of[lq] = next_rob[t];
        next_rob[t] = next_rob[t] + 1;
        epoch_q[lq] = !epoch_q[lq];
        va_of[lq] = {$urandom, $urandom};
        size_of[lq] = $urandom_range(0, 3);
        sign_of[lq] = $urandom_range(0, 1);
        split_of[lq] = $urandom_range(0, 7) == 0;
        held[lq] = 0;
        fresh[lq] = 1;
        replayed[lq] = 0;
        return lq;
      end
    end
    return -1;
  endfunction

  function automatic bit [2:0] pick_reason(bit t);
    int total = 0;
    int roll;
    if (forced_reason[t] >= 0) return forced_reason[t];
    foreach (reason_weight[r]) total += reason_weight[r];
    roll = $urandom_range(0, total - 1);
    foreach (reason_weight[r]) begin
      if (roll < reason_weight[r]) return r;
      roll -= reason_weight[r];
    end
    return 0;
  endfunction

  function automatic bit [7:0] store_rob();
    bit [7:0] stores[4] = '{8'h10, 8'h50, 8'h90, 8'hd0};
    return stores[$urandom_range(0, 3)];
  endfunction

  task automatic idle_inputs();
    ins_valid_s4 = 0;
    ins_thread_s4 = 0;
    ins_rob_s4 = 0;
    ins_lq_s4 = 0;
    ins_epoch_s4 = 0;
    ins_reason_s4 = 0;
    ins_event_s4 = 0;
    ins_va_s4 = 0;
    ins_size_s4 = 0;
    ins_signed_s4 = 0;
    ins_split_s4 = 0;
    tlb_walk_done = 0;
    dc_mshr_free = 0;
    dc_mshr_count = 8'h11;
    sq_wake_std_valid = 0;
    sq_wake_std_thread = 0;
    sq_wake_std_rob = 0;
    sq_wake_drain_valid = 0;
    sq_wake_drain_thread = 0;
    sq_wake_drain_rob = 0;
    dis_probe_done = 0;
    agu_rei_ready = 0;
    flush_valid = 0;
    flush_thread = 0;
    flush_rob = 0;
    dis_viol_valid = 0;
    dis_viol_thread = 0;
    dis_viol_rob = 0;
    dis_viol_pc = 0;
  endtask

  function automatic void clear_environment();
    for (int lq = 0; lq < LQ_ENTRIES; lq++) free_load(lq);
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < 4; s++) begin
        stage_valid[p][s] = 0;
        stage_upper[p][s] = 0;
      end
    end
    s4_replay = '{0, 0};
  endfunction

  // A random live load of thread t, for flush and violation ids.
  function automatic bit live_rob(bit t, output bit [7:0] rob);
    int tries = 0;
    int base = t ? HALF : 0;
    while (tries < 200) begin
      int lq = base + $urandom_range(0, HALF - 1);
      tries++;
      if (state[lq] != L_FREE) begin
        rob = rob_of[lq];
        return 1;
      end
    end
    return 0;
  endfunction

  // DRIVE ONE CYCLE
  // Called just after the clock edge: applies the last cycle's results,
  // moves the pipes and drives this cycle's inputs.
  task automatic drive_cycle();
    int allowed[2];

    idle_inputs();
    settle_allocations();

    // Stage 4 passes that finished
    for (int p = 0; p < 2; p++) begin
      if (final_pass(p, 3) && !s4_replay[p] && state[stage_lq[p][3]] == L_FLIGHT)
        state[stage_lq[p][3]] = L_DONE;
    end

    // Move the pipes, re-issues taken last cycle enter stage 1
    allowed[0] = credit_seen[0] - inflight_seen[0];
    allowed[1] = credit_seen[1] - inflight_seen[1];
    for (int p = 0; p < 2; p++) begin
      for (int s = 3; s > 0; s--) begin
        stage_valid[p][s] = stage_valid[p][s-1];
        stage_lq[p][s] = stage_lq[p][s-1];
        stage_upper[p][s] = stage_upper[p][s-1];
      end
      stage_valid[p][0] = 0;
      stage_upper[p][0] = 0;
      if (lower_half(p, 1)) begin
        stage_valid[p][0] = 1;
        stage_lq[p][0] = stage_lq[p][1];
        stage_upper[p][0] = 1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (model.take[p] && stage_upper[p][0]) mismatch("re-issue taken into an upper half slot");
      else if (model.take[p] && state[model.taken[p].lq] == L_QUEUED &&
          rob_of[model.taken[p].lq] == model.taken[p].rob) begin
        stage_valid[p][0] = 1;
        stage_lq[p][0] = model.taken[p].lq;
        state[model.taken[p].lq] = L_FLIGHT;
        reissues[thread_of(model.taken[p].lq)]++;
      end
    end

    // Parked loads wake after a while
    for (int lq = 0; lq < LQ_ENTRIES; lq++) begin
      if (state[lq] == L_PARKED && park_wait[lq] > 0) park_wait[lq]--;
      if (state[lq] == L_PARKED && park_wait[lq] == 0 && $urandom_range(0, 99) < p_unpark)
        state[lq] = L_WOKEN;
    end

    // Commit in order
    for (int t = 0; t < 2; t++) begin
      repeat (3) begin
        bit found;
        bit [7:0] oldest = oldest_live_rob(t, found);
        int head = -1;
        if (!found) break;
        for (int lq = 0; lq < LQ_ENTRIES; lq++)
        if (state[lq] != L_FREE && thread_of(lq) == t && rob_of[lq] == oldest) head = lq;
        if (head < 0 || state[head] != L_DONE) break;
        free_load(head);
      end
    end

    // Allocation
    if (traffic_on) begin
      for (int t = 0; t < 2; t++) begin
        if (live_count(t) < max_live[t] && $urandom_range(0, 1)) void'(allocate(t));
      end
    end

    // New issue into stage 1, within the credit rule
    issued = '{0, 0};
    for (int p = 0; p < 2; p++) begin
      bit first = $urandom_range(0, 1);
      if (stage_valid[p][0]) continue;
      for (int attempt = 0; attempt < 2; attempt++) begin
        bit t = attempt == 0 ? first : !first;
        int lq;
        int found = -1;
        int start = $urandom_range(0, HALF - 1);
        if (allowed[t] <= 0 || !issue_pipes[t][p]) continue;
        for (int k = 0; k < HALF && found < 0; k++) begin
          lq = (t ? HALF : 0) + ((k + start) % HALF);
          if ((state[lq] == L_WAIT || state[lq] == L_WOKEN) && !held[lq] && !fresh[lq]) found = lq;
        end
        if (found >= 0) begin
          stage_valid[p][0] = 1;
          stage_lq[p][0] = found;
          state[found] = L_FLIGHT;
          allowed[t]--;
          issued[t]++;
          break;
        end
      end
    end
    // thr_active still shows the last cycle here.
    for (int t = 0; t < 2; t++) if (issued[t] > 0 && !thr_active[t]) idle_issues[t]++;

    // Stage 4 inputs
    for (int p = 0; p < 2; p++) begin
      s4_replay[p] = 0;
      if (final_pass(p, 3)) begin
        int lq = stage_lq[p][3];
        bit t = thread_of(lq);
        if (forced_complete[t] >= 0) s4_replay[p] = forced_complete[t] == 0;
        else s4_replay[p] = $urandom_range(0, 99) >= p_complete;
        if (s4_replay[p]) begin
          s4_reason[p] = pick_reason(t);
          case (s4_reason[p])
            LK_RPL_STDATA, LK_RPL_PARTIAL, LK_RPL_ATOMIC:
            s4_event[p] = forced_reason[t] >= 0 ? forced_event[t] : store_rob();
            LK_RPL_PROBE: s4_event[p] = $urandom_range(0, LK_PROBE_QUEUE - 1);
            LK_RPL_MISS: s4_event[p] = $urandom_range(0, 11);
            default: s4_event[p] = 0;
          endcase
          if (keep_reason && replayed[lq]) begin
            s4_reason[p] = last_reason[lq];
            s4_event[p]  = last_event[lq];
          end
          last_reason[lq] = s4_reason[p];
          last_event[lq] = s4_event[p];
          replayed[lq] = 1;
          ins_valid_s4[p] = 1;
          ins_thread_s4[p] = t;
          ins_rob_s4[p*8+:8] = rob_of[lq];
          ins_lq_s4[p*IW+:IW] = lq;
          ins_epoch_s4[p] = epoch_q[lq];
          ins_reason_s4[p*3+:3] = s4_reason[p];
          ins_event_s4[p*8+:8] = s4_event[p];
          ins_va_s4[p*48+:48] = va_of[lq];
          ins_size_s4[p*2+:2] = size_of[lq];
          ins_signed_s4[p] = sign_of[lq];
          ins_split_s4[p] = split_of[lq];
        end
      end
    end

    // Events
    for (int t = 0; t < 2; t++) begin
      tlb_walk_done[t] = $urandom_range(0, 99) < p_walk;
      dc_mshr_free[t] = $urandom_range(0, 99) < p_mshr_free;
      dc_mshr_count[t*4+:4] = ($urandom_range(0, 99) < p_mshr_zero) ? 0 : $urandom_range(1, 6);
    end
    if ($urandom_range(0, 99) < p_std) begin
      sq_wake_std_valid = 1;
      sq_wake_std_thread = $urandom_range(0, 1);
      sq_wake_std_rob = store_rob();
    end
    if ($urandom_range(0, 99) < p_drain) begin
      sq_wake_drain_valid = 1;
      sq_wake_drain_thread = $urandom_range(0, 1);
      sq_wake_drain_rob = store_rob() + $urandom_range(0, 3) - 2;
    end
    for (int slot = 0; slot < LK_PROBE_QUEUE; slot++)
      dis_probe_done[slot] = $urandom_range(0, 99) < p_probe;
    // The slot after a lower half belongs to its upper half.
    for (int p = 0; p < 2; p++)
      agu_rei_ready[p] = $urandom_range(0, 99) < p_rei_ready && !lower_half(p, 0);

    // Flushes and violations
    if ($urandom_range(0, 999) < p_flush || forced_flush >= 0) begin
      bit [7:0] rob;
      bit t = forced_flush >= 0 ? forced_flush[0] : $urandom_range(0, 1);
      if (live_rob(t, rob)) begin
        flush_valid = 1;
        flush_thread = t;
        flush_rob = rob;
      end
    end
    if ($urandom_range(0, 999) < p_viol) begin
      bit [7:0] rob;
      bit t = $urandom_range(0, 1);
      if (live_rob(t, rob)) begin
        dis_viol_valid = 1;
        dis_viol_thread = t;
        dis_viol_rob = rob;
        dis_viol_pc = {$urandom, $urandom};
      end
    end
  endtask

  // Thread activity follows the loads the environment holds. A load allocated
  // in a cycle is held from the next one, as the allocation unit counts it, so
  // a thread that holds nothing can allocate while inactive and have loads
  // taken in the next cycle under the credit of the idle cycle.
  task automatic drive_activity();
    for (int t = 0; t < 2; t++) thr_active[t] = holds_entry(t);
  endtask

  // MODEL INPUTS
  function automatic in_t sample_inputs();
    in_t x;
    x.active = thr_active;
    for (int p = 0; p < 2; p++) begin
      x.ins[p].valid = ins_valid_s4[p];
      x.ins[p].thread = ins_thread_s4[p];
      x.ins[p].rob = ins_rob_s4[p*8+:8];
      x.ins[p].lq = ins_lq_s4[p*IW+:IW];
      x.ins[p].epoch = ins_epoch_s4[p];
      x.ins[p].reason = ins_reason_s4[p*3+:3];
      x.ins[p].event_id = ins_event_s4[p*8+:8];
      x.ins[p].va = ins_va_s4[p*48+:48];
      x.ins[p].size = ins_size_s4[p*2+:2];
      x.ins[p].sign = ins_signed_s4[p];
      x.ins[p].split = ins_split_s4[p];
    end
    x.walk_done = tlb_walk_done;
    x.mshr_free = dc_mshr_free;
    x.mshr_count[0] = dc_mshr_count[3:0];
    x.mshr_count[1] = dc_mshr_count[7:4];
    x.std_valid = sq_wake_std_valid;
    x.std_thread = sq_wake_std_thread;
    x.std_rob = sq_wake_std_rob;
    x.drain_valid = sq_wake_drain_valid;
    x.drain_thread = sq_wake_drain_thread;
    x.drain_rob = sq_wake_drain_rob;
    x.probe_done = dis_probe_done;
    x.rei_ready = agu_rei_ready;
    x.flush_valid = flush_valid;
    x.flush_thread = flush_thread;
    x.flush_rob = flush_rob;
    x.viol_valid = dis_viol_valid;
    x.viol_thread = dis_viol_thread;
    x.viol_rob = dis_viol_rob;
    return x;
  endfunction

  task automatic mismatch(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many mismatches");
  endtask

  // COMPARE
  task automatic compare_outputs();
    for (int t = 0; t < 2; t++) begin
      if (kill_valid[t] !== model.kill_valid[t])
        mismatch($sformatf("kill_valid[%0d] %b, model %b", t, kill_valid[t], model.kill_valid[t]));
      else if (kill_valid[t] && kill_rob[t*8+:8] !== model.kill_rob[t])
        mismatch($sformatf("kill_rob[%0d] %h, model %h", t, kill_rob[t*8+:8], model.kill_rob[t]));
      if (rpl_credit[t*5+:5] !== model.credit[t])
        mismatch($sformatf("rpl_credit[%0d] %0d, model %0d", t, rpl_credit[t*5+:5], model.credit[t]));
    end
    if (viol_valid !== dis_viol_valid) mismatch("viol_valid");
    if (dis_viol_valid && {viol_thread, viol_rob, viol_pc} !== {dis_viol_thread, dis_viol_rob, dis_viol_pc})
      mismatch("viol fields");
    for (int p = 0; p < 2; p++) begin
      if (rpl_park_valid[p] !== model.park_valid[p])
        mismatch($sformatf("rpl_park_valid[%0d] %b, model %b", p, rpl_park_valid[p], model.park_valid[p]));
      else if (rpl_park_valid[p]) begin
        if (rpl_park_lq[p*IW+:IW] !== ins_lq_s4[p*IW+:IW] || rpl_park_epoch[p] !== ins_epoch_s4[p] ||
            rpl_park_reason[p*3+:3] !== ins_reason_s4[p*3+:3] || rpl_park_event[p*8+:8] !== ins_event_s4[p*8+:8])
          mismatch($sformatf("park fields on pipe %0d", p));
      end
      if (rpl_rei_valid[p] !== model.rei[p].valid)
        mismatch($sformatf("rpl_rei_valid[%0d] %b, model %b", p, rpl_rei_valid[p], model.rei[p].valid));
      else if (rpl_rei_valid[p]) begin
        load_t l = model.rei[p].load;
        if (rpl_rei_thread[p] !== l.thread || rpl_rei_rob[p*8+:8] !== l.rob ||
            rpl_rei_lq[p*IW+:IW] !== l.lq[IW-1:0] || rpl_rei_epoch[p] !== l.epoch ||
            rpl_rei_va[p*48+:48] !== l.va || rpl_rei_size[p*2+:2] !== l.size ||
            rpl_rei_signed[p] !== l.sign || rpl_rei_split[p] !== l.split)
          mismatch($sformatf("re-issue fields on pipe %0d: rob %h lq %0d, model rob %h lq %0d", p,
                             rpl_rei_rob[p*8+:8], rpl_rei_lq[p*IW+:IW], l.rob, l.lq));
      end
    end
  endtask

  // Results of the cycle applied to the environment
  task automatic apply_results();
    for (int p = 0; p < 2; p++) begin
      if (ins_valid_s4[p]) begin
        int lq = ins_lq_s4[p*IW+:IW];
        bit t = ins_thread_s4[p];
        case (model.ins_result[p])
          INS_TAKEN: begin
            state[lq] = L_QUEUED;
            inserts[t]++;
          end
          INS_PARK: begin
            state[lq] = L_PARKED;
            park_wait[lq] = $urandom_range(2, 30);
            parks[t]++;
          end
          INS_LOST: mismatch($sformatf("insert of pipe %0d found no free entry", p));
          default: ;
        endcase
      end
    end

    // Kills free every load of the range, in the pipes too
    for (int t = 0; t < 2; t++) begin
      if (model.kill_valid[t]) begin
        for (int lq = 0; lq < LQ_ENTRIES; lq++) begin
          if (state[lq] != L_FREE && thread_of(lq) == t && at_or_after(rob_of[lq], model.kill_rob[t]))
            free_load(lq);
        end
        for (int p = 0; p < 2; p++)
        for (int s = 0; s < 4; s++)
        if (stage_valid[p][s] && state[stage_lq[p][s]] == L_FREE) stage_valid[p][s] = 0;
        for (int p = 0; p < 2; p++) if (model.take[p] && state[model.taken[p].lq] == L_FREE) model.take[p] = 0;
      end
    end

    for (int t = 0; t < 2; t++) begin
      if (model.count(t) > max_count[t]) max_count[t] = model.count(t);
      if (model.wait_count(t) > max_waits[t]) max_waits[t] = model.wait_count(t);
    end
  endtask

  // Order in which each thread's loads enter the re-issue registers while
  // order_check is set. The takes themselves can pass each other, because a
  // register waits while the slot of its pipe belongs to an upper half.
  always @(posedge clk) begin
    bit loads[2];
    if (rst_n && order_check) begin
      for (int p = 0; p < 2; p++) loads[p] = !rpl_rei_valid[p] || agu_rei_ready[p];
      #1;
      for (int p = 0; p < 2; p++) begin
        if (loads[p] && rpl_rei_valid[p]) begin
          if (!older(last_rei_rob[rpl_rei_thread[p]], rpl_rei_rob[p*8+:8])) order_errors++;
          last_rei_rob[rpl_rei_thread[p]] = rpl_rei_rob[p*8+:8];
        end
      end
    end
  end

  // ONE CYCLE
  task automatic step();
    @(posedge clk);
    if (rst_n) model.commit();
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    #1;
    if (rst_n) begin
      drive_cycle();
      drive_activity();
      lq_epoch = epoch_q;
    end
    #1;
    in_now = sample_inputs();
    model.evaluate(in_now, 128'(epoch_q));
    #2;
    compare_outputs();
    credit_seen[0] = model.credit[0];
    credit_seen[1] = model.credit[1];
    inflight_seen[0] = inflight(0);
    inflight_seen[1] = inflight(1);
    if (rst_n) apply_results();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Let the queue drain with every wake event on.
  task automatic drain(int cycles);
    int saved_complete = p_complete;
    bit saved_traffic = traffic_on;
    traffic_on = 0;
    p_complete = 100;
    p_walk = 50;
    p_mshr_free = 50;
    p_std = 50;
    p_drain = 50;
    p_probe = 50;
    p_unpark = 50;
    run(cycles);
    p_complete = saved_complete;
    traffic_on = saved_traffic;
  endtask

  task automatic default_knobs();
    max_live = '{24, 24};
    p_complete = 60;
    reason_weight = '{4, 3, 3, 3, 2, 1, 3, 2};
    forced_reason = '{-1, -1};
    forced_event = '{0, 0};
    forced_complete = '{-1, -1};
    issue_pipes = '{2'b11, 2'b11};
    p_walk = 8;
    p_mshr_free = 10;
    p_mshr_zero = 3;
    p_std = 10;
    p_drain = 10;
    p_probe = 10;
    p_flush = 4;
    p_viol = 4;
    p_rei_ready = 90;
    p_unpark = 20;
    forced_flush = -1;
    traffic_on = 1;
    keep_reason = 0;
  endtask

  // No event source and no kill, so loads wait until the phase raises their event
  task automatic quiet_events();
    p_walk = 0;
    p_mshr_free = 0;
    p_mshr_zero = 0;
    p_std = 0;
    p_drain = 0;
    p_probe = 0;
    p_flush = 0;
    p_viol = 0;
  endtask

  function automatic void clear_observations();
    max_count = '{0, 0};
    max_waits = '{0, 0};
    parks = '{0, 0};
    inserts = '{0, 0};
    reissues = '{0, 0};
    idle_issues = '{0, 0};
  endfunction

  function automatic bit pipes_idle();
    for (int p = 0; p < 2; p++) for (int s = 0; s < 4; s++) if (stage_valid[p][s]) return 0;
    return 1;
  endfunction

  task automatic expect_true(bit condition, string what);
    if (!condition) mismatch(what);
  endtask

  task automatic do_reset();
    rst_n = 0;
    idle_inputs();
    model.reset();
    clear_environment();
    run(3);
    @(negedge clk);
    rst_n = 1;
  endtask

  // DIRECTED PHASES
  task automatic phase_reasons();
    // Every reason alone, first without its event and then with it.
    for (int reason = 0; reason < 8; reason++) begin
      default_knobs();
      max_live = '{10, 0};
      p_complete = 0;
      forced_reason = '{reason, -1};
      forced_event = '{8'h50, 0};
      quiet_events();
      clear_observations();
      run(60);
      if (reason == LK_RPL_MISS) expect_true(inserts[0] == 0 && parks[0] > 0, "MISS loads park");
      else if (reason == LK_RPL_BANK) expect_true(reissues[0] > 2, "BANK loads run again");
      else expect_true(reissues[0] == 0 && inserts[0] > 0, $sformatf("reason %0d waits for its event", reason));
      forced_reason = '{-1, -1};
      drain(150);
      expect_true(model.count(0) == 0, $sformatf("reason %0d drained", reason));
    end
  endtask

  task automatic phase_caps();
    // Thread 0 alone fills all 16 entries, then with thread 1 active each holds at most 8.
    default_knobs();
    max_live = '{40, 0};
    p_complete = 0;
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    p_walk = 0;
    p_flush = 0;
    p_viol = 0;
    clear_observations();
    run(120);
    expect_true(max_count[0] == 16, $sformatf("thread 0 alone reached %0d entries", max_count[0]));
    drain(200);
    max_live = '{40, 40};
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    p_walk = 0;
    clear_observations();
    run(150);
    expect_true(max_count[0] <= 8 && max_count[1] <= 8 && max_count[0] + max_count[1] >= 14,
                $sformatf("shared caps gave %0d and %0d", max_count[0], max_count[1]));
    forced_reason = '{-1, -1};
    drain(300);
  endtask

  task automatic phase_activation();
    // Thread 1 becomes active while thread 0, alone until then, has loads in
    // flight that were issued against a cap of 16.
    for (int trigger = 4; trigger <= 14; trigger++) begin
      default_knobs();
      max_live = '{40, 0};
      p_complete = 0;
      forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
      p_walk = 0;
      p_flush = 0;
      p_viol = 0;
      p_rei_ready = 100;
      clear_observations();
      for (int k = 0; k < 100 && model.count(0) < trigger; k++) step();
      max_live = '{40, 40};
      run(40);
      // Thread 0 above its cap takes its loads out and back in while thread 1 fills.
      p_walk = 5;
      run(60);
      p_complete = 50;
      p_walk = 20;
      run(150);
      expect_true(max_count[1] > 0, $sformatf("activation at %0d: thread 1 got entries", trigger));
      forced_reason = '{-1, -1};
      drain(300);
    end
  endtask

  task automatic phase_wait_cap();
    // Loads waiting on one store: four entries, the rest park.
    default_knobs();
    max_live = '{20, 0};
    p_complete = 0;
    forced_reason = '{LK_RPL_STDATA, -1};
    forced_event = '{8'h90, 0};
    p_std = 0;
    p_drain = 0;
    p_unpark = 0;
    p_flush = 0;
    p_viol = 0;
    clear_observations();
    run(100);
    expect_true(max_waits[0] == LK_RPL_WAIT_MAX && parks[0] > 0,
                $sformatf("wait cap: %0d waits, %0d parks", max_waits[0], parks[0]));
    forced_reason = '{-1, -1};
    drain(200);
  endtask

  task automatic phase_r6();
    // Twelve loads wait on store 0x30 whose data comes from an unissued load.
    int producer;
    int waiting;
    default_knobs();
    max_live = '{0, 10};
    traffic_on = 1;
    p_complete = 0;
    forced_reason = '{LK_RPL_PARTIAL, LK_RPL_TLB};
    forced_event = '{8'h30, 0};
    p_std = 0;
    p_drain = 0;
    p_unpark = 0;
    p_walk = 0;
    p_flush = 0;
    p_viol = 0;
    producer = allocate(0);
    held[producer] = 1;
    repeat (12) void'(allocate(0));
    clear_observations();
    run(80);
    waiting = 0;
    for (int lq = 0; lq < HALF; lq++) if (state[lq] == L_QUEUED || state[lq] == L_PARKED) waiting++;
    expect_true(waiting == 12 && model.wait_count(0) == LK_RPL_WAIT_MAX && parks[0] == 8,
                $sformatf("R6 setup: %0d waiting, %0d in the queue", waiting, model.wait_count(0)));
    expect_true(model.credit[0] >= 1, "R6: the producing load has a credit");
    held[producer] = 0;
    forced_reason = '{-1, LK_RPL_TLB};
    p_complete = 100;
    for (int k = 0; k < 20 && state[producer] != L_DONE && state[producer] != L_FREE; k++) step();
    expect_true(state[producer] == L_DONE || state[producer] == L_FREE, "R6: the producing load ran");
    // Its store drains, which ends every wait.
    p_drain = 100;
    p_unpark = 50;
    run(60);
    waiting = 0;
    for (int lq = 0; lq < HALF; lq++) if (state[lq] == L_QUEUED || state[lq] == L_PARKED) waiting++;
    expect_true(waiting == 0, $sformatf("R6: %0d loads still wait", waiting));
    forced_reason = '{-1, -1};
    drain(200);
  endtask

  task automatic phase_excess();
    // Thread 0 alone holds four store data waits and eight walk replays. Thread
    // 1 becomes active and no store data or walk ever comes: thread 0 parks its
    // waits and is back at its cap, and thread 1 gets its 8 credits, within a
    // fixed number of cycles.
    int start;
    int back_at_cap;
    int full_credit;
    default_knobs();
    keep_reason = 1;
    max_live = '{4, 0};
    p_complete = 0;
    forced_reason = '{LK_RPL_STDATA, LK_RPL_TLB};
    forced_event = '{8'h90, 0};
    p_std = 0;
    p_drain = 0;
    p_walk = 0;
    p_unpark = 0;
    p_flush = 0;
    p_viol = 0;
    p_rei_ready = 100;
    clear_observations();
    run(40);
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    max_live = '{12, 0};
    run(60);
    expect_true(model.count(0) == 12 && model.wait_count(0) == LK_RPL_WAIT_MAX,
                $sformatf("excess setup: %0d entries, %0d waits", model.count(0), model.wait_count(0)));
    max_live = '{12, 12};
    for (int k = 0; k < 20 && !thr_active[1]; k++) step();
    start = cycle;
    back_at_cap = -1;
    full_credit = -1;
    for (int k = 0; k < EXCESS_BOUND + 10; k++) begin
      step();
      if (back_at_cap < 0 && model.count(0) <= LK_RPL_SHARED_MAX) back_at_cap = cycle - start;
      if (full_credit < 0 && model.credit[1] + model.count(1) >= LK_RPL_SHARED_MAX)
        full_credit = cycle - start;
    end
    $display("excess: thread 0 at its cap after %0d cycles, thread 1 credits full after %0d",
             back_at_cap, full_credit);
    expect_true(back_at_cap >= 0 && back_at_cap <= EXCESS_BOUND - 4,
                $sformatf("excess: thread 0 back at its cap after %0d cycles", back_at_cap));
    expect_true(full_credit >= 0 && full_credit <= EXCESS_BOUND,
                $sformatf("excess: thread 1 credits full after %0d cycles", full_credit));
    expect_true(model.wait_count(0) == 0, "excess: thread 0 holds no wait");
    forced_reason = '{-1, -1};
    keep_reason = 0;
    drain(300);
  endtask

  function automatic int allocate_whole(bit t);
    int lq = allocate(t);
    if (lq >= 0) split_of[lq] = 0;
    return lq;
  endfunction

  // Directed cases whose loads replay TLB and wait for a walk that never comes. Each starts
  // from reset, so that a lost load of one case does not hang the next.
  task automatic walk_replay_start();
    do_reset();
    default_knobs();
    quiet_events();
    traffic_on = 0;
    p_unpark = 0;
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    clear_observations();
  endtask

  task automatic walk_replay_end(string label);
    forced_reason = '{-1, -1};
    forced_complete = '{-1, -1};
    drain(200);
    expect_true(live_count(0) == 0 && live_count(1) == 0, $sformatf(
                "%s: %0d and %0d loads never finished", label, live_count(0), live_count(1)));
  endtask

  // Thread HEAVY holds 14 walk replays above its cap and its sibling runs one
  // hit on a credit of 2. The sibling then holds nothing for GAP cycles,
  // allocates two loads in the last of them and has them taken in the next
  // cycle under the credit it had, while HEAVY takes loads on LANES under the
  // credit formed in the idle cycles. Every load misses the TLB and inserts.
  task automatic window_case(bit heavy, int gap, bit [1:0] lanes);
    bit sibling = !heavy;
    int hit;
    int idle_credit;
    string label = $sformatf(
        "idle window, thread %0d idle %0d cycles, pipes %b", sibling, gap, lanes);
    walk_replay_start();
    p_rei_ready = 100;
    forced_complete[heavy] = 0;

    // Fourteen walk replays
    repeat (14) void'(allocate_whole(heavy));
    for (int k = 0; k < 40 && !(model.count(heavy) == 14 && pipes_idle()); k++) step();
    expect_true(model.count(heavy) == 14 && !thr_active[sibling], $sformatf(
                "%s: setup holds %0d entries", label, model.count(heavy)));

    // One hit of the sibling
    forced_complete[sibling] = 1;
    hit = allocate_whole(sibling);
    for (int k = 0; k < 40 && state[hit] != L_FREE; k++) step();
    idle_credit = model.credit[sibling];
    expect_true(state[hit] == L_FREE && !thr_active[sibling] && idle_credit == LK_RPL_ENTRIES - 14,
                $sformatf("%s: sibling committed its hit on a credit of %0d", label, idle_credit));

    // The idle cycles
    repeat (gap - 1) step();
    expect_true(!thr_active[sibling], $sformatf("%s: sibling still idle", label));
    forced_complete[sibling] = 0;
    issue_pipes[heavy] = lanes;
    repeat (2) void'(allocate_whole(sibling));
    repeat (2) void'(allocate_whole(heavy));
    step();
    if (gap == 1)
      expect_true(issued[sibling] == 2, $sformatf(
                  "%s: sibling took %0d loads under its idle credit", label, issued[sibling]));
    run(12);
    $display("%s: %0d and %0d entries, %0d and %0d inserts", label, model.count(0), model.count(1),
             inserts[0], inserts[1]);

    issue_pipes = '{2'b11, 2'b11};
    walk_replay_end(label);
  endtask

  task automatic phase_window();
    for (int heavy = 0; heavy < 2; heavy++)
    for (int gap = 1; gap <= 3; gap++)
    for (int lanes = 1; lanes <= 3; lanes++) window_case(heavy, gap, lanes);
  endtask

  function automatic int loads_in(bit t, lstate_t in_state);
    int c = 0;
    for (int lq = 0; lq < LQ_ENTRIES; lq++) if (state[lq] == in_state && thread_of(lq) == t) c++;
    return c;
  endfunction

  // Both threads idle after a reset, then thread LONE runs alone on walk
  // replays that never wake. The expected credits are formed here from the
  // credit rule and the loads the environment holds, so a credit below the
  // rule fails even where the model agrees with the design.
  task automatic settle_case(bit lone);
    bit sibling = !lone;
    int settled = LK_RPL_ENTRIES - LK_LD_PIPES;
    int expected[2];
    int next[2];
    int counted[2];
    bit [1:0] active;
    string pattern = "";
    string label = $sformatf("settle, thread %0d alone", lone);
    thr_active = 0;
    walk_replay_start();
    forced_complete = '{0, 0};

    // Both idle, settled from the second credit after reset
    run(2);
    for (int k = 0; k < 20; k++) begin
      expect_true(model.credit[0] == settled && model.credit[1] == settled, $sformatf(
                  "%s: idle credits %0d and %0d, expected %0d", label, model.credit[0],
                  model.credit[1], settled));
      step();
    end

    // One thread alone
    for (int k = 0; k < LK_RPL_ENTRIES; k++) void'(allocate_whole(lone));
    expected = '{settled, settled};
    counted = '{0, 0};
    active = thr_active;
    for (int k = 0; k < 3 * LK_RPL_ENTRIES; k++) begin
      int ready = expected[lone] - inflight_seen[lone];
      int want = loads_in(lone, L_WAIT);
      if (want > LK_LD_PIPES) want = LK_LD_PIPES;
      if (want > ready) want = ready < 0 ? 0 : ready;

      for (int t = 0; t < 2; t++) begin
        int s = 1 - t;
        int bound;
        if (!active[s]) bound = expected[s] < LK_LD_PIPES ? expected[s] : LK_LD_PIPES;
        else bound = counted[s] + 10;  // t idle in the last 7 cycles
        next[t] = LK_RPL_ENTRIES - counted[t] - bound;
        if (next[t] < 0) next[t] = 0;
      end

      step();
      pattern = {pattern, $sformatf("%0d", issued[lone])};
      expect_true(!thr_active[sibling] && issued[sibling] == 0, $sformatf(
                  "%s: sibling stays idle", label));
      expect_true(issued[lone] == want, $sformatf(
                  "%s: %0d loads taken in cycle %0d, the rule allows %0d", label,
                  issued[lone], k + 1, want));
      expect_true(model.credit[0] == next[0] && model.credit[1] == next[1], $sformatf(
                  "%s: model credits %0d and %0d in cycle %0d, the rule gives %0d and %0d",
                  label, model.credit[0], model.credit[1], k + 1, next[0], next[1]));

      // Nothing leaves the queue, so the entries counted are those held.
      expected = next;
      counted[lone] = loads_in(lone, L_QUEUED);
      active = thr_active;
    end
    $display("%s: loads taken per cycle %s", label, pattern);
    expect_true(loads_in(lone, L_QUEUED) == LK_RPL_ENTRIES && model.count(lone) == LK_RPL_ENTRIES,
                $sformatf("%s: %0d loads inserted", label, loads_in(lone, L_QUEUED)));

    walk_replay_end(label);
  endtask

  task automatic phase_settle();
    for (int lone = 0; lone < 2; lone++) settle_case(lone);
  endtask

  task automatic phase_order();
    // Loads inserted out of ROB order come back oldest first once their walk is done.
    default_knobs();
    max_live = '{14, 14};
    p_complete = 0;
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    p_walk = 0;
    p_flush = 0;
    p_viol = 0;
    run(80);
    traffic_on = 0;
    run(10);
    p_rei_ready = 100;
    last_rei_rob[0] = next_rob[0] - 8'd120;
    last_rei_rob[1] = next_rob[1] - 8'd120;
    order_errors = 0;
    order_check = 1;
    p_complete = 100;
    p_walk = 100;
    run(6);
    p_walk = 0;
    run(30);
    order_check = 0;
    expect_true(order_errors == 0, $sformatf("%0d re-issues out of ROB order", order_errors));
    forced_reason = '{-1, -1};
    drain(200);
  endtask

  task automatic phase_epoch();
    // An LQ entry reallocated under a waiting replay entry: the entry is dropped.
    int victim = -1;
    default_knobs();
    max_live = '{6, 0};
    p_complete = 0;
    forced_reason = '{LK_RPL_TLB, -1};
    p_walk = 0;
    p_flush = 0;
    p_viol = 0;
    run(40);
    traffic_on = 0;
    for (int lq = 0; lq < HALF; lq++) if (state[lq] == L_QUEUED) victim = lq;
    expect_true(victim >= 0, "epoch: a load waits in the queue");
    if (victim >= 0) begin
      int held_before = model.count(0);
      epoch_q[victim] = !epoch_q[victim];
      free_load(victim);
      run(2);
      expect_true(model.count(0) == held_before - 1, "epoch: the stale entry was dropped");
    end
    forced_reason = '{-1, -1};
    drain(200);
  endtask

  task automatic phase_flush_one();
    // A flush of thread 0 leaves thread 1's entries alone.
    int before1;
    default_knobs();
    max_live = '{12, 12};
    p_complete = 0;
    forced_reason = '{LK_RPL_TLB, LK_RPL_TLB};
    p_walk = 0;
    p_flush = 0;
    p_viol = 0;
    run(60);
    traffic_on = 0;
    run(6);
    before1 = model.count(1);
    forced_flush = 0;
    p_rei_ready = 0;
    step();
    forced_flush = -1;
    expect_true(model.kill_valid == 2'b01, "flush of thread 0 only");
    step();
    expect_true(model.count(1) == before1 && before1 > 0,
                $sformatf("flush of thread 0 kept thread 1: %0d of %0d", model.count(1), before1));
    forced_reason = '{-1, -1};
    drain(200);
  endtask

  // A re-issue taken in the cycle before a hand-driven cycle goes back to the core.
  task automatic manual_edge();
    @(posedge clk);
    if (rst_n) model.commit();
    cycle++;
    #1;
    settle_allocations();
    for (int p = 0; p < 2; p++) begin
      if (model.take[p] && state[model.taken[p].lq] == L_QUEUED) state[model.taken[p].lq] = L_WAIT;
      if (final_pass(p, 3) && !s4_replay[p] && state[stage_lq[p][3]] == L_FLIGHT)
        state[stage_lq[p][3]] = L_DONE;
      s4_replay[p] = 0;
      for (int s = 0; s < 4; s++) begin
        if (stage_valid[p][s] && state[stage_lq[p][s]] == L_FLIGHT) state[stage_lq[p][s]] = L_WAIT;
        stage_valid[p][s] = 0;
      end
    end
    idle_inputs();
  endtask

  task automatic phase_merge();
    // Core flush and violation of one thread in one cycle: older, equal, younger.
    bit [7:0] cases[3] = '{8'h18, 8'h20, 8'h28};
    for (int k = 0; k < 3; k++) begin
      manual_edge();
      flush_valid = 1;
      flush_thread = 1;
      flush_rob = cases[k];
      dis_viol_valid = 1;
      dis_viol_thread = 1;
      dis_viol_rob = 8'h20;
      dis_viol_pc = 48'h1234;
      #1;
      in_now = sample_inputs();
      model.evaluate(in_now, 128'(epoch_q));
      #2;
      compare_outputs();
      expect_true(kill_valid == 2'b10 && kill_rob[15:8] == (k == 2 ? 8'h20 : cases[k]),
                  $sformatf("merge case %0d: kill %b rob %h", k, kill_valid, kill_rob[15:8]));
      expect_true(viol_valid && viol_rob == 8'h20, "violation still reported");
      apply_results();
    end
    // Core flush of thread 0, violation of thread 1
    manual_edge();
    flush_valid = 1;
    flush_thread = 0;
    flush_rob = 8'h40;
    dis_viol_valid = 1;
    dis_viol_thread = 1;
    dis_viol_rob = 8'h70;
    #1;
    in_now = sample_inputs();
    model.evaluate(in_now, 128'(epoch_q));
    #2;
    compare_outputs();
    expect_true(kill_valid == 2'b11 && kill_rob == {8'h70, 8'h40}, "one kill per thread");
    apply_results();
  endtask

  // One hand-driven cycle after manual_edge(), with the inputs already set.
  task automatic hand_cycle();
    #1;
    in_now = sample_inputs();
    model.evaluate(in_now, 128'(epoch_q));
    #2;
    compare_outputs();
    apply_results();
  endtask

  // A load inserts LEAD cycles after its event and must run again exactly when
  // the insert matches it: a whole load in the insert cycle and the one before,
  // a split also two cycles back, when its lower half was in stage 3.
  task automatic split_wake_case(bit [2:0] reason, bit split, int lead);
    int lq;
    bit woken = lead <= 1 || (split && lead == 2);
    bit seen = 0;
    bit [7:0] event_id = reason == LK_RPL_PROBE ? 8'd3 : 8'h50;
    string outcome;
    default_knobs();
    traffic_on = 0;
    p_complete = 100;
    quiet_events();
    p_unpark = 0;
    p_rei_ready = 100;
    manual_edge();
    lq = allocate(0);
    state[lq] = L_FLIGHT;
    split_of[lq] = split;
    hand_cycle();
    for (int k = lead; k >= 0; k--) begin
      manual_edge();
      drive_activity();
      lq_epoch = epoch_q;
      if (k == lead) begin
        case (reason)
          LK_RPL_TLB: tlb_walk_done[0] = 1;
          LK_RPL_MSHR: dc_mshr_free[0] = 1;
          LK_RPL_STDATA: begin
            sq_wake_std_valid = 1;
            sq_wake_std_rob   = event_id;
          end
          LK_RPL_PARTIAL, LK_RPL_ATOMIC: begin
            sq_wake_drain_valid = 1;
            sq_wake_drain_rob   = event_id;
          end
          default: dis_probe_done[event_id[2:0]] = 1;
        endcase
      end
      if (k == 0) begin
        ins_valid_s4[1] = 1;
        ins_thread_s4[1] = 0;
        ins_rob_s4[15:8] = rob_of[lq];
        ins_lq_s4[IW+:IW] = lq;
        ins_epoch_s4[1] = epoch_q[lq];
        ins_reason_s4[5:3] = reason;
        ins_event_s4[15:8] = event_id;
        ins_va_s4[95:48] = va_of[lq];
        ins_size_s4[3:2] = size_of[lq];
        ins_signed_s4[1] = sign_of[lq];
        ins_split_s4[1] = split;
      end
      hand_cycle();
    end
    for (int k = 0; k < 6; k++) begin
      step();
      for (int p = 0; p < 2; p++) if (rpl_rei_valid[p] && rpl_rei_lq[p*IW+:IW] == lq) seen = 1;
    end
    outcome = $sformatf("%s load, reason %0d, event %0d cycles before its insert: %s",
                        split ? "split" : "whole", reason, lead, seen ? "ran again" : "still waits");
    expect_true(seen == woken, outcome);
    drain(60);
    expect_true(model.count(0) == 0, "split wake case drained");
  endtask

  task automatic phase_split_wake();
    for (int reason = LK_RPL_TLB; reason <= LK_RPL_PROBE; reason++) begin
      if (reason == LK_RPL_MISS) continue;
      split_wake_case(reason, 1, 2);
      split_wake_case(reason, 0, 2);
    end
    split_wake_case(LK_RPL_TLB, 1, 3);
    split_wake_case(LK_RPL_TLB, 1, 1);
    split_wake_case(LK_RPL_MSHR, 1, 3);
    split_wake_case(LK_RPL_MSHR, 1, 1);
  endtask

  task automatic phase_reset();
    // Reset in mid-traffic, then an insert in the first cycle after it.
    default_knobs();
    run(200);
    @(posedge clk);
    if (rst_n) model.commit();
    #3;
    rst_n = 0;
    model.reset();
    clear_environment();
    idle_inputs();
    #1;
    expect_true(rpl_rei_valid == 0 && rpl_credit == 0, "outputs cleared by reset");
    run(3);
    @(negedge clk);
    rst_n = 1;
    // First cycle after reset: two inserts presented directly.
    @(posedge clk);
    model.commit();
    #1;
    idle_inputs();
    drive_activity();
    for (int p = 0; p < 2; p++) begin
      int lq = allocate(p);
      state[lq] = L_FLIGHT;
      ins_valid_s4[p] = 1;
      ins_thread_s4[p] = p;
      ins_rob_s4[p*8+:8] = rob_of[lq];
      ins_lq_s4[p*IW+:IW] = lq;
      ins_epoch_s4[p] = epoch_q[lq];
      ins_reason_s4[p*3+:3] = LK_RPL_BANK;
      ins_va_s4[p*48+:48] = va_of[lq];
    end
    thr_active = 2'b11;
    lq_epoch = epoch_q;
    #1;
    in_now = sample_inputs();
    model.evaluate(in_now, 128'(epoch_q));
    #2;
    compare_outputs();
    expect_true(model.ins_result[0] == INS_TAKEN && model.ins_result[1] == INS_TAKEN,
                "inserts in the first cycle after reset");
    apply_results();
    credit_seen = '{0, 0};
    inflight_seen = '{0, 0};
    drain(100);
    expect_true(model.count(0) == 0 && model.count(1) == 0, "queue empty after the reset phase");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    order_check = 0;
    epoch_q = '0;
    next_rob = '{8'h00, 8'h80};
    credit_seen = '{0, 0};
    inflight_seen = '{0, 0};
    thr_active = 0;
    lq_epoch = '0;
    default_knobs();
    clear_environment();
    idle_inputs();
    do_reset();

    $display("cycle %0d: reasons", cycle);
    phase_reasons();
    $display("cycle %0d: split wake", cycle);
    phase_split_wake();
    $display("cycle %0d: caps", cycle);
    phase_caps();
    $display("cycle %0d: activation", cycle);
    phase_activation();
    $display("cycle %0d: wait cap", cycle);
    phase_wait_cap();
    $display("cycle %0d: r6", cycle);
    phase_r6();
    $display("cycle %0d: excess", cycle);
    phase_excess();
    $display("cycle %0d: idle window", cycle);
    phase_window();
    $display("cycle %0d: settle", cycle);
    phase_settle();
    $display("cycle %0d: order", cycle);
    phase_order();
    $display("cycle %0d: epoch", cycle);
    phase_epoch();
    $display("cycle %0d: flush one", cycle);
    phase_flush_one();
    $display("cycle %0d: merge", cycle);
    phase_merge();
    $display("cycle %0d: reset", cycle);
    phase_reset();

    // RANDOM
    default_knobs();
    clear_observations();
    run(RANDOM_CYCLES / 2);
    max_live = '{30, 0};
    run(RANDOM_CYCLES / 4);
    // A sibling that holds few loads is often idle for a cycle.
    max_live = '{30, 2};
    run(RANDOM_CYCLES / 4);
    max_live = '{30, 30};
    p_flush = 20;
    p_viol = 20;
    run(RANDOM_CYCLES / 4);
    drain(300);

    $display("inserts %0d/%0d, parks %0d/%0d, re-issues %0d/%0d", inserts[0], inserts[1], parks[0],
             parks[1], reissues[0], reissues[1]);
    $display("random: loads taken right after an idle cycle %0d/%0d", idle_issues[0],
             idle_issues[1]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule

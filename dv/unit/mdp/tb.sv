module tb;
  import mdp_model_pkg::*;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter RANDOM_CYCLES = 40000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam JW = LK_SQ_IDX_W;
  localparam PAIRS = 6;
  localparam SWEEP_CYCLES = 130;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [3:0] alloc_valid;
  logic [3:0] alloc_thread;
  logic [11:0] alloc_kind;
  logic [31:0] alloc_rob;
  logic [191:0] alloc_pc;
  logic [1:0] alloc_ready;
  logic [4*JW-1:0] alloc_sq;
  wire [3:0] pred_valid;
  wire [4*JW-1:0] pred_sq;
  logic stc_valid;
  logic [JW-1:0] stc_sq;
  logic [1:0] kill_valid;
  logic [15:0] kill_rob;
  logic [1:0] viol_kill;
  logic [7:0] viol_rob;
  logic dis_viol_valid;
  logic dis_viol_thread;
  logic [47:0] dis_viol_pc;
  logic dis_viol_store;
  logic [JW-1:0] dis_viol_sq;
  logic reg_mdp_enable;
  logic [4:0] reg_ssit_clear_log2;

  lk_mdp #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (alloc_valid),
      .alloc_thread       (alloc_thread),
      .alloc_kind         (alloc_kind),
      .alloc_rob          (alloc_rob),
      .alloc_pc           (alloc_pc),
      .alloc_ready        (alloc_ready),
      .alloc_sq           (alloc_sq),
      .pred_valid         (pred_valid),
      .pred_sq            (pred_sq),
      .stc_valid          (stc_valid),
      .stc_sq             (stc_sq),
      .kill_valid         (kill_valid),
      .kill_rob           (kill_rob),
      .viol_kill          (viol_kill),
      .viol_rob           (viol_rob),
      .dis_viol_valid     (dis_viol_valid),
      .dis_viol_thread    (dis_viol_thread),
      .dis_viol_pc        (dis_viol_pc),
      .dis_viol_store     (dis_viol_store),
      .dis_viol_sq        (dis_viol_sq),
      .reg_mdp_enable     (reg_mdp_enable),
      .reg_ssit_clear_log2(reg_ssit_clear_log2)
  );

  // CORE AND SQ STATE
  typedef struct {
    bit [7:0] rob;
    bit [2:0] kind;
    int sq;
    bit [47:0] pc;
    bit resolved;
    int resolved_at;
    int born;
  } op_t;

  op_t ops[2][$];  // live ops of each thread in program order
  bit [7:0] next_rob[2];
  bit sq_busy[SQ_ENTRIES];
  bit sq_thread[SQ_ENTRIES];
  bit [7:0] sq_rob[SQ_ENTRIES];

  // Store-load PC pairs of each thread
  bit [47:0] pair_store_pc[2][PAIRS];
  bit [47:0] pair_load_pc[2][PAIRS];

  // PLAN OF THE CURRENT CYCLE
  in_t plan;
  bit [7:0] plan_rob[2];
  bit plan_sq_taken[SQ_ENTRIES];
  bit core_flushed[2];
  bit allow_commit;

  // For each load lane: SQ entries holding older store-kind ops of its thread at the alloc
  bit allowed_now[4][SQ_ENTRIES];
  bit allowed_prev[4][SQ_ENTRIES];
  bit load_now[4];
  bit load_prev[4];

  mdp_model model = new(SQ_ENTRIES);
  int cycle;
  int errors;
  bit checking;

  // OBSERVATIONS
  int predictions;
  int group_predictions;
  int gated_predictions;
  int violations_sent;
  int kills_sent;
  int kills_with_alloc;
  int resets_done;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many mismatches");
  endtask

  function automatic bit [47:0] random_pc();
    bit [47:0] pc = {$urandom, $urandom};
    pc[47:41] = 0;
    pc[0] = 0;
    return pc;
  endfunction

  function automatic void clear_environment();
    ops[0].delete();
    ops[1].delete();
    next_rob[0] = $urandom;
    next_rob[1] = $urandom;
    foreach (sq_busy[i]) sq_busy[i] = 0;
    foreach (load_prev[i]) load_prev[i] = 0;
  endfunction

  function automatic void new_pairs(bit shared);
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < PAIRS; k++) begin
        if (shared && t == 1) begin
          pair_store_pc[1][k] = pair_store_pc[0][k];
          pair_load_pc[1][k]  = pair_load_pc[0][k];
        end else begin
          pair_store_pc[t][k] = random_pc();
          pair_load_pc[t][k]  = random_pc();
        end
      end
      // Two loads of one store, so that sets merge
      pair_store_pc[t][1] = pair_store_pc[t][0];
    end
  endfunction

  // PLANNING
  function automatic void start_plan();
    plan = '{default: 0};
    plan.enable = reg_mdp_enable;
    plan.clear_log2 = reg_ssit_clear_log2;
    plan.ready = 2'b11;
    plan_rob = next_rob;
    foreach (plan_sq_taken[i]) plan_sq_taken[i] = 0;
    core_flushed = '{0, 0};
    allow_commit = 1;
    for (int i = 0; i < 4; i++) begin
      load_now[i] = 0;
      for (int s = 0; s < SQ_ENTRIES; s++) allowed_now[i][s] = 0;
    end
  endfunction

  function automatic int oldest_distance(bit t);
    if (ops[t].size() == 0) return 0;
    return 8'(plan_rob[t] - ops[t][0].rob);
  endfunction

  function automatic int free_sq();
    int start = $urandom_range(0, SQ_ENTRIES - 1);
    for (int k = 0; k < SQ_ENTRIES; k++) begin
      int s = (start + k) % SQ_ENTRIES;
      if (!sq_busy[s] && !plan_sq_taken[s]) return s;
    end
    return -1;
  endfunction

  // Puts an op on a lane. Returns its SQ entry for a store-kind op, else 0, or -1 when it
  // cannot be placed. Lanes must be filled in increasing order within a thread.
  function automatic int place(int lane, bit t, bit [2:0] kind, bit [47:0] pc);
    int sq = 0;
    bit transfer = plan.ready[t];
    if (transfer && oldest_distance(t) >= 100) return -1;
    if (kind != K_LOAD) begin
      sq = free_sq();
      if (sq < 0) return -1;
      if (transfer) plan_sq_taken[sq] = 1;
    end else begin
      sq = $urandom_range(0, SQ_ENTRIES - 1);
    end
    plan.lane[lane] = '{valid: 1, thread: t, kind: kind, rob: plan_rob[t], pc: pc, sq: sq};
    if (transfer && kind == K_LOAD) begin
      load_now[lane] = 1;
      for (int s = 0; s < SQ_ENTRIES; s++) allowed_now[lane][s] = sq_busy[s] && sq_thread[s] == t;
      for (int j = 0; j < lane; j++) begin
        if (plan.lane[j].valid && plan.lane[j].thread == t && plan.lane[j].kind != K_LOAD)
          allowed_now[lane][plan.lane[j].sq] = 1;
      end
    end
    if (transfer) plan_rob[t]++;
    return sq;
  endfunction

  function automatic void plan_kill(bit t, bit [7:0] rob);
    plan.kill_valid[t] = 1;
    plan.kill_rob[t]   = rob;
  endfunction

  function automatic void plan_stc(bit t, int sq);
    plan.stc_valid = 1;
    plan.stc_thread = t;
    plan.stc_sq = sq;
  endfunction

  function automatic void plan_violation(bit t, bit [47:0] pc, int sq, bit from_store);
    plan.viol_valid = 1;
    plan.viol_thread = t;
    plan.viol_pc = pc;
    plan.viol_sq = sq;
    plan.viol_store = from_store;
  endfunction

  // KILL PORTS
  // A planned kill reaches the core flush port, the violation port or both. Of two, one starts
  // at the planned id and the other at the same or a younger one, so the ops they take are the
  // plan's. The violation port carries one id, so it serves one thread a cycle. The routes come
  // from a random stream of their own, which leaves the plans of the other draws unchanged.
  int kills_split[3];
  int kill_seed = 1;

  task automatic drive_kills();
    bit viol_used = 0;
    kill_valid = '0;
    kill_rob = '0;
    viol_kill = '0;
    viol_rob = '0;
    for (int t = 0; t < 2; t++) begin
      int route;
      bit [7:0] later;
      if (!plan.kill_valid[t]) continue;
      route = viol_used ? 0 : {$random(kill_seed)} % 4;
      later = plan.kill_rob[t] + 8'({$random(kill_seed)} % 4);
      if (route != 1) begin
        kill_valid[t] = 1;
        kill_rob[t*8+:8] = route == 3 ? later : plan.kill_rob[t];
      end
      if (route != 0) begin
        viol_kill[t] = 1;
        viol_rob = route == 2 ? later : plan.kill_rob[t];
        viol_used = 1;
      end
      kills_split[route == 3 ? 2 : route]++;
    end
  endtask

  // ONE CYCLE
  task automatic drive();
    for (int i = 0; i < 4; i++) begin
      alloc_valid[i] = plan.lane[i].valid;
      alloc_thread[i] = plan.lane[i].thread;
      alloc_kind[i*3+:3] = plan.lane[i].kind;
      alloc_rob[i*8+:8] = plan.lane[i].rob;
      alloc_pc[i*48+:48] = plan.lane[i].pc;
      alloc_sq[i*JW+:JW] = JW'(plan.lane[i].sq);
    end
    alloc_ready = plan.ready;
    stc_valid = plan.stc_valid;
    stc_sq = JW'(plan.stc_sq);
    drive_kills();
    dis_viol_valid = plan.viol_valid;
    dis_viol_thread = plan.viol_thread;
    dis_viol_pc = plan.viol_pc;
    dis_viol_store = plan.viol_store;
    dis_viol_sq = JW'(plan.viol_sq);
  endtask

  task automatic check();
    model.step(plan);
    for (int i = 0; i < 4; i++) begin
      int seen_sq = pred_sq[i*JW+:JW];
      if (pred_valid[i] !== model.pred_valid[i]) begin
        fail($sformatf("lane %0d pred_valid %b, model %b", i, pred_valid[i], model.pred_valid[i]));
      end else if (pred_valid[i] && seen_sq != model.pred_sq[i]) begin
        fail($sformatf("lane %0d pred_sq %0d, model %0d", i, seen_sq, model.pred_sq[i]));
      end
      if (pred_valid[i] === 1'b1) begin
        predictions++;
        if (model.group_pred[i]) group_predictions++;
        if (!load_prev[i])
          fail($sformatf("lane %0d predicted without a load in the cycle before", i));
        else if (seen_sq >= SQ_ENTRIES || !allowed_prev[i][seen_sq])
          fail($sformatf("lane %0d names SQ entry %0d, not an older store of its thread", i, seen_sq
               ));
      end
      if (!reg_mdp_enable && load_prev[i]) gated_predictions++;
    end
  endtask

  function automatic void apply();
    // Allocs
    for (int i = 0; i < 4; i++) begin
      lane_t l = plan.lane[i];
      if (!l.valid || !plan.ready[l.thread]) continue;
      ops[l.thread].push_back('{rob: l.rob, kind: l.kind, sq: l.sq, pc: l.pc, resolved: 0,
                              resolved_at: 0, born: cycle});
      if (l.kind != K_LOAD) begin
        sq_busy[l.sq] = 1;
        sq_thread[l.sq] = l.thread;
        sq_rob[l.sq] = l.rob;
      end
    end
    next_rob = plan_rob;

    // Store complete
    if (plan.stc_valid) begin
      bit t = plan.stc_thread;
      for (int k = 0; k < ops[t].size(); k++) begin
        if (ops[t][k].kind != K_LOAD && ops[t][k].sq == plan.stc_sq) begin
          ops[t][k].resolved = 1;
          ops[t][k].resolved_at = cycle;
        end
      end
    end

    // Kills
    for (int t = 0; t < 2; t++) begin
      if (!plan.kill_valid[t]) continue;
      for (int k = ops[t].size() - 1; k >= 0; k--) begin
        if (at_or_after(ops[t][k].rob, plan.kill_rob[t])) begin
          if (ops[t][k].kind != K_LOAD) sq_busy[ops[t][k].sq] = 0;
          ops[t].delete(k);
        end
      end
      next_rob[t] = plan.kill_rob[t];
    end

    // Commits
    for (int t = 0; t < 2; t++) begin
      if (plan.kill_valid[t] || !allow_commit) continue;
      for (int n = 0; n < 3 && ops[t].size() > 0; n++) begin
        op_t op = ops[t][0];
        bit  ok;
        if (op.kind == K_LOAD) ok = op.born + 2 <= cycle && $urandom_range(0, 2) != 0;
        else if (op.kind == K_FENCE) ok = $urandom_range(0, 3) == 0;
        else ok = op.resolved && op.resolved_at < cycle && $urandom_range(0, 1) == 0;
        if (!ok) break;
        if (op.kind != K_LOAD) sq_busy[op.sq] = 0;
        void'(ops[t].pop_front());
      end
    end

    allowed_prev = allowed_now;
    load_prev = load_now;
  endfunction

  // Drives the plan for one cycle, checks the outputs and moves the environment on.
  task automatic run_cycle();
    drive();
    @(negedge clk);
    check();
    apply();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic idle_cycles(int n);
    repeat (n) begin
      start_plan();
      run_cycle();
    end
  endtask

  task automatic do_reset(int length);
    rst_n = 1'b0;
    clear_environment();
    start_plan();
    drive();
    model.reset();
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets_done++;
  endtask

  // RANDOM TRAFFIC
  int p_viol, p_flush, p_stc, p_alloc, p_pair, p_not_ready, p_store;

  function automatic bit [47:0] pick_pc(bit t, bit store);
    int k = $urandom_range(0, PAIRS - 1);
    if ($urandom_range(0, 99) >= p_pair) return random_pc();
    return store ? pair_store_pc[t][k] : pair_load_pc[t][k];
  endfunction

  function automatic bit partner(bit t, bit [47:0] store_pc, bit [47:0] load_pc);
    for (int k = 0; k < PAIRS; k++)
    if (pair_store_pc[t][k] == store_pc && pair_load_pc[t][k] == load_pc) return 1;
    return 0;
  endfunction

  function automatic void random_violation();
    bit t = $urandom_range(0, 1);
    int stores[$];
    int store_k, load_k;
    int loads[$];
    int partners[$];
    for (int k = 0; k < ops[t].size(); k++) begin
      bit [2:0] kind = ops[t][k].kind;
      if ((kind == K_STORE || kind == K_SC || kind == K_AMO) && ops[t][k].born + 3 <= cycle)
        stores.push_back(k);
    end
    if (stores.size() == 0) return;
    store_k = stores[$urandom_range(0, stores.size()-1)];
    for (int k = store_k + 1; k < ops[t].size(); k++) begin
      if (ops[t][k].kind != K_LOAD) continue;
      loads.push_back(k);
      if (partner(t, ops[t][store_k].pc, ops[t][k].pc)) partners.push_back(k);
    end
    if (loads.size() == 0) return;
    if (partners.size() > 0 && $urandom_range(0, 3) != 0)
      load_k = partners[$urandom_range(0, partners.size()-1)];
    else load_k = loads[$urandom_range(0, loads.size()-1)];
    plan_violation(t, ops[t][load_k].pc, ops[t][store_k].sq, $urandom_range(0, 9) != 0);
    plan_kill(t, ops[t][load_k].rob);
    violations_sent++;
  endfunction

  function automatic void random_flush();
    bit t = $urandom_range(0, 1);
    bit [7:0] rob;
    if (plan.kill_valid[t]) return;
    if (ops[t].size() == 0 || $urandom_range(0, 4) == 0) rob = next_rob[t];
    else rob = ops[t][$urandom_range(0, ops[t].size()-1)].rob;
    plan_kill(t, rob);
    core_flushed[t] = 1;
  endfunction

  function automatic void random_stc();
    bit t = $urandom_range(0, 1);
    int candidates[$];
    for (int k = 0; k < ops[t].size(); k++) begin
      if (gets_store_complete(ops[t][k].kind) && !ops[t][k].resolved && ops[t][k].born + 3 <= cycle)
        candidates.push_back(k);
    end
    if (candidates.size() == 0) return;
    plan_stc(t, ops[t][candidates[$urandom_range(0, candidates.size()-1)]].sq);
  endfunction

  function automatic bit [2:0] random_store_kind();
    int roll = $urandom_range(0, 99);
    if (roll < 70) return K_STORE;
    if (roll < 78) return K_FENCE;
    if (roll < 84) return K_LR;
    if (roll < 90) return K_SC;
    return K_AMO;
  endfunction

  function automatic void random_plan();
    int loads = 0;
    int stores = 0;
    start_plan();
    for (int t = 0; t < 2; t++) plan.ready[t] = $urandom_range(0, 99) >= p_not_ready;
    if ($urandom_range(0, 999) < p_viol) random_violation();
    if ($urandom_range(0, 999) < p_flush) random_flush();
    if ($urandom_range(0, 99) < p_stc) random_stc();
    if (plan.kill_valid != 0) kills_sent++;
    for (int lane = 0; lane < 4; lane++) begin
      bit t = $urandom_range(0, 1);
      bit store;
      bit [2:0] kind;
      if ($urandom_range(0, 99) >= p_alloc) continue;
      if (core_flushed[t]) t = !t;
      if (core_flushed[t]) continue;
      store = $urandom_range(0, 99) < p_store;
      if (store && stores == 1) store = 0;
      if (!store && loads == 3) continue;
      kind = store ? random_store_kind() : K_LOAD;
      if (place(lane, t, kind, pick_pc(t, store)) < 0) continue;
      if (store) stores++;
      else loads++;
      if (plan.kill_valid[t] && plan.ready[t]) kills_with_alloc++;
    end
  endfunction

  task automatic random_phase(int cycles);
    repeat (cycles) begin
      random_plan();
      run_cycle();
      if ($urandom_range(0, 999) == 0) reg_mdp_enable = !reg_mdp_enable;
    end
  endtask

  // DIRECTED CASES
  bit [47:0] store_pc_a = 48'h0000_4000_1a40;
  bit [47:0] load_pc_a = 48'h0000_4000_2c06;
  bit [47:0] store_pc_b = 48'h0000_0812_0388;
  bit [47:0] load_pc_b = 48'h0000_0812_09f2;

  task automatic expect_pred(int lane, bit valid, int sq, string what);
    if (pred_valid[lane] !== valid)
      fail($sformatf("%s: lane %0d pred_valid %b, expected %b", what, lane, pred_valid[lane], valid
           ));
    else if (valid && pred_sq[lane*JW+:JW] != sq)
      fail($sformatf("%s: lane %0d pred_sq %0d, expected %0d", what, lane, pred_sq[lane*JW+:JW], sq
           ));
  endtask

  // Allocs the pair's store and then its load, lets a violation name them and waits for the
  // training to end.
  task automatic train_pair(bit t, bit [47:0] store_pc, bit [47:0] load_pc);
    int sq;
    bit [7:0] load_rob;
    start_plan();
    sq = place(0, t, K_STORE, store_pc);
    run_cycle();
    start_plan();
    load_rob = plan_rob[t];
    void'(place(0, t, K_LOAD, load_pc));
    run_cycle();
    start_plan();
    plan_violation(t, load_pc, sq, 1);
    plan_kill(t, load_rob);
    allow_commit = 0;
    run_cycle();
    start_plan();
    plan_stc(t, sq);
    run_cycle();
    idle_cycles(8);
  endtask

  // Resolves and commits everything of a thread, so that it has no store in the LFST.
  task automatic drain_thread(bit t);
    for (int guard = 0; guard < 200 && ops[t].size() > 0; guard++) begin
      start_plan();
      for (int k = 0; k < ops[t].size(); k++) begin
        if (gets_store_complete(
                ops[t][k].kind
            ) && !ops[t][k].resolved && ops[t][k].born + 3 <= cycle) begin
          plan_stc(t, ops[t][k].sq);
          break;
        end
      end
      run_cycle();
    end
    if (ops[t].size() != 0) fail("thread did not drain");
  endtask

  task automatic directed_pair();
    int sq;
    start_plan();
    sq = place(0, 0, K_STORE, store_pc_a);
    run_cycle();
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(0, 0, 0, "load before training");
    drain_thread(0);
    train_pair(0, store_pc_a, load_pc_a);
    drain_thread(0);
    start_plan();
    sq = place(0, 0, K_STORE, store_pc_a);
    run_cycle();
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(0, 1, sq, "load after one training");
    drain_thread(0);
  endtask

  task automatic directed_flush();
    int sq0, sq1;
    bit [7:0] store_rob0;
    train_pair(1, store_pc_b, load_pc_b);
    drain_thread(1);
    start_plan();
    store_rob0 = plan_rob[0];
    sq0 = place(0, 0, K_STORE, store_pc_a);
    run_cycle();
    start_plan();
    sq1 = place(0, 1, K_STORE, store_pc_b);
    void'(place(1, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(1, 1, sq0, "thread 0 load before the flush");
    start_plan();
    plan_kill(0, store_rob0);
    void'(place(0, 1, K_LOAD, load_pc_b));
    run_cycle();
    expect_pred(0, 1, sq1, "thread 1 load in the flush cycle of thread 0");
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    void'(place(1, 1, K_LOAD, load_pc_b));
    run_cycle();
    expect_pred(0, 0, 0, "thread 0 load after its store was flushed");
    expect_pred(1, 1, sq1, "thread 1 load after the flush of thread 0");
    drain_thread(0);
    drain_thread(1);
  endtask

  task automatic directed_same_cycle();
    int sq, sq2;
    start_plan();
    sq = place(0, 0, K_STORE, store_pc_a);
    void'(place(1, 0, K_LOAD, load_pc_a));
    void'(place(2, 1, K_LOAD, load_pc_b));
    run_cycle();
    expect_pred(1, 1, sq, "load after its store in one cycle");
    expect_pred(2, 0, 0, "other thread's load in the same cycle");
    drain_thread(0);
    drain_thread(1);
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    sq2 = place(1, 0, K_STORE, store_pc_a);
    run_cycle();
    expect_pred(0, 0, 0, "load before its store in one cycle");
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(0, 1, sq2, "load in the cycle after the store");
    drain_thread(0);
    // A store of the other thread with the same PC finds an entry of thread 0 and joins no set.
    start_plan();
    void'(place(0, 1, K_STORE, store_pc_a));
    void'(place(1, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(1, 0, 0, "load after a store of the other thread in one cycle");
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(0, 0, 0, "load after a store of the other thread");
    drain_thread(1);
    drain_thread(0);
  endtask

  function automatic bit [47:0] fresh_pc(bit [9:0] avoid[$]);
    for (int guard = 0; guard < 1000; guard++) begin
      bit [47:0] pc = random_pc();
      bit clash = 0;
      foreach (avoid[k]) if (ssit_index(pc) == avoid[k]) clash = 1;
      if (!clash) return pc;
    end
    return random_pc();
  endfunction

  // Thread 1 trains fresh pairs until its next set takes the set id of pair A, which thread 0
  // holds, and then a store of thread 1 in that set id meets loads of thread 0.
  task automatic directed_shared_set_id();
    bit [9:0] avoid[$];
    bit [5:0] target = model.ssit[ssit_index(load_pc_a)].ssid;
    bit [47:0] store_pc_c, load_pc_c;
    int sq;
    avoid = '{
        ssit_index(store_pc_a),
        ssit_index(load_pc_a),
        ssit_index(store_pc_b),
        ssit_index(load_pc_b)
    };
    for (int guard = 0; guard < 200 && model.next_ssid != target; guard++) begin
      bit [47:0] store_pc = fresh_pc(avoid);
      bit [47:0] load_pc = fresh_pc(avoid);
      avoid.push_back(ssit_index(store_pc));
      avoid.push_back(ssit_index(load_pc));
      train_pair(1, store_pc, load_pc);
      drain_thread(1);
    end
    store_pc_c = fresh_pc(avoid);
    load_pc_c  = fresh_pc(avoid);
    train_pair(1, store_pc_c, load_pc_c);
    drain_thread(1);
    if (model.ssit[ssit_index(
            load_pc_c
        )].ssid != target || model.ssit[ssit_index(
            load_pc_a
        )].thread != 0)
      fail("could not give both threads one set id");
    // Both threads are drained, so thread 0 may continue from any id. Ids just after thread 1's
    // make the store look older than the loads of thread 0 to a compare that ignores the thread.
    next_rob[0] = next_rob[1] + 8'd1;
    start_plan();
    sq = place(0, 1, K_STORE, store_pc_c);
    void'(place(1, 0, K_LOAD, load_pc_a));
    run_cycle();
    expect_pred(1, 0, 0, "load after a store of the other thread with its set id in one cycle");
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc_a));
    void'(place(1, 1, K_LOAD, load_pc_c));
    run_cycle();
    expect_pred(0, 0, 0, "load after a store of the other thread with its set id");
    expect_pred(1, 1, sq, "load of the store's thread");
    drain_thread(0);
    drain_thread(1);
  endtask

  // A pair whose entries share one SSIT row is written back in one cycle.
  task automatic directed_same_row();
    bit [9:0] avoid[$];
    bit [47:0] store_pc, load_pc;
    int sq;
    avoid = '{
        ssit_index(store_pc_a),
        ssit_index(load_pc_a),
        ssit_index(store_pc_b),
        ssit_index(load_pc_b)
    };
    store_pc = fresh_pc(avoid);
    load_pc = store_pc ^ 48'h2;
    train_pair(0, store_pc, load_pc);
    drain_thread(0);
    start_plan();
    sq = place(0, 0, K_STORE, store_pc);
    run_cycle();
    start_plan();
    void'(place(0, 0, K_LOAD, load_pc));
    run_cycle();
    expect_pred(0, 1, sq, "load of a pair trained in one SSIT row");
    drain_thread(0);
  endtask

  // Pair B of thread 1 is trained, the unit is reset, and the pair is allocated while the sweep
  // has not yet reached its rows.
  task automatic directed_reset();
    if (!model.ssit[ssit_index(load_pc_b)].valid || !model.ssit[ssit_index(store_pc_b)].valid) begin
      train_pair(1, store_pc_b, load_pc_b);
      drain_thread(1);
    end
    do_reset(2);
    start_plan();
    void'(place(0, 1, K_STORE, store_pc_b));
    run_cycle();
    start_plan();
    void'(place(0, 1, K_LOAD, load_pc_b));
    run_cycle();
    expect_pred(0, 0, 0, "load of a trained pair during the sweep after reset");
    drain_thread(1);
    idle_cycles(SWEEP_CYCLES);
    start_plan();
    void'(place(0, 1, K_STORE, store_pc_b));
    run_cycle();
    start_plan();
    void'(place(0, 1, K_LOAD, load_pc_b));
    run_cycle();
    expect_pred(0, 0, 0, "load of a pair trained before reset");
    drain_thread(1);
  endtask

  // MAIN
  initial begin
    int phase;
    reg_mdp_enable = 1'b1;
    reg_ssit_clear_log2 = 5'd0;
    errors = 0;
    cycle = 0;
    new_pairs(0);
    do_reset(3);

    // The SSIT reads as empty until the sweep after reset has ended.
    idle_cycles(SWEEP_CYCLES);
    directed_pair();
    directed_flush();
    directed_same_cycle();
    directed_shared_set_id();
    directed_same_row();
    directed_reset();

    p_viol = 30;
    p_flush = 10;
    p_stc = 70;
    p_alloc = 60;
    p_pair = 80;
    p_not_ready = 10;
    p_store = 35;
    for (phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: reg_ssit_clear_log2 = 5'd0;
        1: reg_ssit_clear_log2 = 5'd12;
        2: reg_ssit_clear_log2 = 5'd8;
        default: reg_ssit_clear_log2 = 5'($urandom_range(1, 10));
      endcase
      if (phase == 4) new_pairs(1);
      p_viol  = $urandom_range(5, 60);
      p_flush = $urandom_range(2, 20);
      random_phase(RANDOM_CYCLES / 8);
      if (phase == 3 || phase == 6) do_reset($urandom_range(1, 4));
    end

    $display("predictions %0d, same-cycle %0d, trainings %0d, new sets %0d, merges %0d",
             predictions, group_predictions, model.trainings, model.new_sets, model.merges);
    $display("sweeps %0d, dropped %0d, violations %0d, kills %0d (%0d with allocs), resets %0d",
             model.sweeps, model.dropped, violations_sent, kills_sent, kills_with_alloc,
             resets_done);
    $display("kills by flush %0d, by violation %0d, by both %0d", kills_split[0], kills_split[1],
             kills_split[2]);
    if (predictions < 100 || group_predictions == 0 || model.merges == 0 || model.sweeps < 3 ||
        kills_with_alloc == 0 || gated_predictions == 0 || kills_split[0] == 0 ||
        kills_split[1] == 0 || kills_split[2] == 0)
      fail("the run did not reach every case it counts");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule

// With translation on, an access whose pages all translate is predicted not to
// fault. Other accesses are left unpredicted.
class lk_mapped_faults extends lk_rvwmo_fault_hook;
  lk_core core;

  virtual function bit predict(int t, int kind, bit [63:0] va, int size, output bit fault,
                               output int cause, output bit [63:0] tval);
    bit [39:0] pa;
    bit [63:0] last = va + 64'((1 << size) - 1);
    fault = 0;
    cause = 0;
    tval  = 0;
    if (!core.ptw.translate(core.root[t], core.mode[t], va[47:0], pa)) return 0;
    return core.ptw.translate(core.root[t], core.mode[t], last[47:0], pa);
  endfunction
endclass

// Follows every filter probe from the port events and the L1 write monitor, and
// counts the probed thread's resident load lines at it. A load is in its filter from the cycle
// after its first stage 3 until its commit. A store address probes its own
// thread in S3, a store buffer write of one thread probes the other thread, and
// a snoop invalidation probes both, from the cycle after the event. Evictions
// are not seen at the ports and are not counted.
class lk_filter_watch;
  localparam int STORE_CHECK = 0;
  localparam int SIBLING_WRITE = 1;
  localparam int SNOOP = 2;

  lk_core core;
  virtual lk_core_if vif;
  virtual lk_l2_if l2_vif;
  int counters = 512;
  bit counting;  // inside the measurement window

  longint due[$];
  int due_thread[$];
  int due_source[$];

  longint probes;
  longint by_source[3];
  longint resident_sum;
  int resident_min = -1;
  int resident_max = -1;
  real predicted_sum;

  function new(lk_core core, virtual lk_core_if vif, virtual lk_l2_if l2_vif);
    this.core = core;
    this.vif = vif;
    this.l2_vif = l2_vif;
    core.model.keep_write_events = 1;
  endfunction

  function int resident_lines(int t, longint now);
    bit seen[bit [33:0]];
    foreach (core.live[t][i]) begin
      lk_op op = core.live[t][i];
      bit [39:0] last;
      if (op.kind != LK_KIND_LOAD || !op.ld_done || op.committed || op.discarded) continue;
      if (op.ld_cycle + 2 >= now) continue;
      last = op.pa + 40'(op.bytes() - 1);
      seen[op.pa[39:6]] = 1;
      seen[last[39:6]] = 1;
    end
    return seen.num();
  endfunction

  // Chance that a probe of a line outside the filter finds every counter of its
  // hashes set, with n random lines resident.
  function real false_hit(int n);
    real empty = (1.0 - 1.0 / counters) ** (LK_FLT_HASHES * n);
    return (1.0 - empty) ** LK_FLT_HASHES;
  endfunction

  function void schedule(int t, longint at, int source);
    due.push_back(at);
    due_thread.push_back(t);
    due_source.push_back(source);
  endfunction

  function void take(int t, int source, longint now);
    int n;
    if (!counting) return;
    n = resident_lines(t, now);
    probes++;
    by_source[source]++;
    resident_sum += n;
    if (resident_min < 0 || n < resident_min) resident_min = n;
    if (n > resident_max) resident_max = n;
    predicted_sum += false_hit(n);
  endfunction

  function void sample();
    longint now = lk_cycle;
    if (vif.sta_valid === 1'b1 && vif.sta_ready[vif.sta_thread] === 1'b1)
      schedule(vif.sta_thread, now + 2, STORE_CHECK);
    while (core.model.write_events.size() != 0) begin
      bit [34:0] write = core.model.write_events.pop_front();
      schedule(write[34] ? 0 : 1, now + 1, SIBLING_WRITE);
    end
    if (l2_vif.snp_valid === 1'b1 && l2_vif.snp_ready === 1'b1 && l2_vif.snp_opcode == LK_SNP_INV)
      for (int t = 0; t < 2; t++) schedule(t, now + 1, SNOOP);
    for (int i = due.size() - 1; i >= 0; i--) begin
      if (due[i] > now) continue;
      take(due_thread[i], due_source[i], now);
      due.delete(i);
      due_thread.delete(i);
      due_source.delete(i);
    end
  endfunction

  function real mean_resident();
    return probes == 0 ? 0.0 : real'(resident_sum) / probes;
  endfunction

  function real predicted_pct();
    return probes == 0 ? 0.0 : 100.0 * predicted_sum / probes;
  endfunction

  function void report();
    $display(
        "filter watch: %0d probes (%0d store checks, %0d sibling writes, %0d snoops), %0d to %0d resident lines in the probed thread, %0.1f on average",
        probes, by_source[STORE_CHECK], by_source[SIBLING_WRITE], by_source[SNOOP], resident_min,
        resident_max, mean_resident());
    $display("filter watch: %0.2f %% needless searches expected for random lines at that occupancy",
             predicted_pct());
  endfunction
endclass

class lk_env;
  virtual lk_core_if core_vif;
  virtual lk_l2_if l2_vif;
  virtual lk_ptw_if ptw_vif;
  lk_mem mem;
  lk_l2_model l2;
  lk_ptw_model ptw;
  lk_rvwmo model;
  lk_gen gen;
  lk_core core;
  lk_case script;
  lk_trace trace[2];
  lk_reg_agent regs;
  lk_xlat xlat;
  lk_xlat_faults xlat_faults;
  lk_filter_watch filter_watch;

  // BUILD
  int lq_entries = 72;
  int sq_entries = 56;
  int flt_counters = 512;

  // KNOBS
  string test = "smoke";
  int resets = 0;
  longint max_cycles = 300000;
  int drain_cycles = 300;
  int perf_cycles = 20000;
  int mdp_iterations = 40;
  int mdp_store_delay = 24;  // cycles from the store's alloc to its sta
  bit mdp_enable = 1;
  bit mdp_sibling;  // thread 1 runs the same loop after thread 0

  // STATE
  bit finished;
  int errors;
  int resets_done;
  longint reset_after[$];  // committed ops before each reset
  longint quiet_since = -1;

  // MEASUREMENTS
  real loads_per_cycle = -1.0;
  real stores_per_cycle = -1.0;
  int load_to_use = -1;
  real isolation_solo = -1.0;
  real isolation_shared = -1.0;
  bit store_sibling;  // thread 1 runs the store stream instead of the miss stream
  real needless_pct = -1.0;
  longint filter_probes;
  longint filter_needless;
  localparam int FILTER_RESIDENT = 36;  // load lines per thread at each measured probe
  int violation_latency = -1;
  bit mdp_violated[2][$];  // by thread and iteration
  bit mdp_predicted[2][$];
  bit drained;  // the run is over and only the final register reads remain
  // Requests offered in the first cycle after reset: SFENCE.VMA (bit 0), register
  // accesses around the release (bit 1) and a snoop (bit 2).
  bit [2:0] first_ports;
  bit first_check;
  int first_cycles_checked;

  function new(virtual lk_core_if core_vif, virtual lk_l2_if l2_vif, virtual lk_ptw_if ptw_vif);
    this.core_vif = core_vif;
    this.l2_vif   = l2_vif;
    this.ptw_vif  = ptw_vif;
  endfunction

  function void fail(string message);
    errors++;
    $error("cycle %0d: %s", lk_cycle, message);
  endfunction

  function int knob(string name, int value);
    int given;
    if ($value$plusargs({name, "=%d"}, given)) return given;
    return value;
  endfunction

  // BUILD AND KNOBS
  function void configure();
    string case_name;
    void'($value$plusargs("TEST=%s", test));
    mem = new();
    l2 = new(l2_vif, mem);
    ptw = new(ptw_vif, mem);
    model = new(mem);
    gen = new();
    core = new(core_vif, l2_vif, model, gen, ptw);
    regs = new(core_vif, core);
    regs.config_value = {8'h0, 4'(LK_THREADS), 4'($clog2(flt_counters)), 8'(sq_entries),
                         8'(lq_entries)};

    case (test)
      "smoke": begin
        gen.ops_per_thread = 16;
        gen.shared_pct = 0;
        gen.max_delay = 4;
      end
      "random", "reset": begin
        gen.ops_per_thread = 2000;
        core.flush_per_mille = 3;
        l2.req_stall_pct = 20;
        l2.snp_rsp_stall_pct = 20;
        l2.snoop_per_mille = 5;
        l2.write_per_mille = 5;
        ptw.req_stall_pct = 10;
        resets = test == "reset" ? 3 : 0;
      end
      "perf": begin
        gen.ops_per_thread = 0;
        gen.max_delay = 0;
        core.perf_banks = 1;
        core.alloc_pct = 100;
      end
      "isolation": begin
        gen.ops_per_thread = 0;
        gen.max_delay = 0;
        core.perf_banks = 1;
        core.alloc_pct = 100;
        l2.latency = 40;
      end
      "filter": begin
        gen.ops_per_thread = 0;
        gen.max_delay = 0;
        filter_watch = new(core, core_vif, l2_vif);
        filter_watch.counters = flt_counters;
      end
      "mdp_train": begin
        gen.ops_per_thread = 0;
        gen.max_delay = 0;
      end
      "case": begin
        if (!$value$plusargs("CASE=%s", case_name)) fail("+TEST=case needs +CASE=<file stem>");
        script = new(case_name, mem, l2);
        script.core = core;
        script.regs = regs;
        core.script = script;
        gen.ops_per_thread = 0;
        if (!script.load({"dv/tests/cases/", case_name, ".txt"}))
          fail($sformatf("cannot read dv/tests/cases/%s.txt", case_name));
        else configure_races();
      end
      "trace": begin
        for (int t = 0; t < 2; t++) trace[t] = lk_trace::open(t);
        if (trace[0] == null) fail("+TEST=trace needs +TRACE=<stream stem>");
        gen.ops_per_thread = 0;
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    // Plusargs override the test's defaults.
    gen.ops_per_thread = knob("OPS", gen.ops_per_thread);
    gen.thread_on[1] = knob("THREADS", 2) > 1;
    gen.misalign_pct = knob("MISALIGN", gen.misalign_pct);
    gen.page_cross_pct = knob("PAGE_CROSS", gen.page_cross_pct);
    gen.shared_pct = knob("SHARED", gen.shared_pct);
    gen.atomic_pct = knob("ATOMICS", gen.atomic_pct);
    gen.fence_pct = knob("FENCES", gen.fence_pct);
    gen.hot_pct = knob("HOT", gen.hot_pct);
    gen.repeat_pct = knob("REPEAT", gen.repeat_pct);
    if (knob("FENCE_BOUND", 0) != 0) model.order_bound = lk_rvwmo::spec_order_bound();
    gen.max_delay = knob("DELAY", gen.max_delay);
    core.dis = knob("DIS", 1);
    core.follow_pred = knob("PRED", 1);
    core.viol_transfers = knob("VIOL_TRANSFERS", 0) != 0;
    core.viol_flush_pct = knob("VIOL_FLUSH", core.viol_flush_pct);
    core.flush_per_mille = knob("FLUSH", core.flush_per_mille);
    core.watchdog = knob("WATCHDOG", 5000);
    l2.grant_watchdog = core.watchdog;
    l2.latency = knob("L2_LAT", l2.latency);
    l2.req_stall_pct = knob("L2_STALL", l2.req_stall_pct);
    l2.snp_rsp_stall_pct = knob("SNP_STALL", l2.snp_rsp_stall_pct);
    l2.snoop_per_mille = knob("SNOOP", l2.snoop_per_mille);
    l2.write_per_mille = knob("OUTSIDE", l2.write_per_mille);
    l2.busy_pct = knob("L2_BUSY", 0);
    ptw.req_stall_pct = knob("PTW_STALL", ptw.req_stall_pct);
    ptw.hold_pct = knob("PTW_FLUSH", 0);
    ptw.hold_max = knob("PTW_HOLD_MAX", ptw.hold_max);
    resets = knob("RESETS", resets);
    max_cycles = knob("MAX_CYCLES", int'(max_cycles));
    perf_cycles = knob("PERF_CYCLES", perf_cycles);
    gen.perf_store_every = knob("PERF_STORE_EVERY", gen.perf_store_every);
    store_sibling = knob("STORE_SHARE", 0) != 0;
    gen.store_share = knob("STORE_SHARE", gen.store_share);
    mdp_iterations = knob("ITERATIONS", mdp_iterations);
    mdp_store_delay = knob("STORE_DELAY", mdp_store_delay);
    mdp_enable = knob("MDP", 1) != 0;
    mdp_sibling = knob("SIBLING", 0) != 0;
    foreach (trace[t])
    if (trace[t] != null) begin
      trace[t].max_ops = knob("TRACE_OPS", 0);
      trace[t].setup(mem, gen);
    end
    regs.access_per_mille = knob("REGS", 0);
    regs.start_control = knob("CONTROL", -1);
    first_ports = knob("FIRST_PORTS", test == "reset" ? 7 : 0);
    regs.reset_accesses = regs.access_per_mille != 0 || first_ports[1];

    if (knob("XLAT", 0) == 2) begin
      xlat = new(core, gen, ptw);
      xlat_faults = new(core, ptw);
      model.fault_hook = xlat_faults;
      xlat.change_per_mille = knob("XLAT_CHANGES", xlat.change_per_mille);
      xlat.satp_per_mille = knob("XLAT_SATP", xlat.satp_per_mille);
      xlat.sfence_per_mille = knob("XLAT_SFENCE", xlat.sfence_per_mille);
      gen.extra_pct = knob("EXTRA_PAGES", 25);
      gen.noncanonical_pct = knob("NONCANONICAL", 3);
      gen.misaligned_atomic_pct = knob("MISALIGNED_ATOMICS", 10);
      ptw.extra_delay_max = knob("WALK_DELAY", 30);
      xlat.walk_error_pct = knob("PTW_ERR", 0);
      xlat.build();
    end else if (knob("XLAT", 0) != 0) begin
      lk_mapped_faults faults = new();
      faults.core = core;
      model.fault_hook = faults;
      build_tables();
    end else begin
      lk_rvwmo_bare_faults faults = new();
      model.fault_hook = faults;
    end
    begin
      bit [39:0] lines[$];
      gen.shared_lines(lines);
      foreach (lines[i]) begin
        l2.shared_lines.push_back(lines[i]);
        l2.shared[lines[i][39:6]] = 1;
        model.track_line(lines[i]);
      end
    end
    plan_resets();
    $display("test %s: %0d ops per thread, DIS=%0d PRED=%0d XLAT=%0d RESETS=%0d REGS=%0d", test,
             gen.ops_per_thread, core.dis, core.follow_pred, core.xlat, resets,
             regs.access_per_mille);
  endfunction

  // A case line "l2 race pa=PA [data=DATA]" has the L2 model snoop the line
  // ahead of its first UPGRADE, with an outside write of DATA at PA if given.
  function void configure_races();
    foreach (script.events[i]) begin
      lk_case_event e = script.events[i];
      string value;
      bit [39:0] pa;
      bit [63:0] data;
      bit write;
      if (e.verb != "l2" || e.words.size() < 2 || e.words[1] != "race") continue;
      if (!script.field(e.words, "pa", value)) begin
        fail($sformatf("case line %0d: a race needs pa=: %s", e.number, e.line));
        continue;
      end
      pa = script.number(value);
      write = script.field(e.words, "data", value);
      data = write ? script.number(value) : 0;
      l2.race_upgrade(pa, write, data);
    end
  endfunction

  // Thread 0 translates with Sv39 and thread 1 with Sv48, each with its own
  // root and ASID. Both map the shared pool to the same frames.
  function void build_tables();
    gen.xlat  = 1;
    core.xlat = 1;
    for (int t = 0; t < 2; t++) begin
      core.mode[t] = t == 0 ? LK_SATP_SV39 : LK_SATP_SV48;
      core.root[t] = ptw.new_table();
      gen.map_pages(ptw, core.root[t], core.mode[t], t);
      core.satp[t] = ptw.satp(core.mode[t], 16'(t + 1), core.root[t]);
    end
  endfunction

  function void plan_resets();
    longint total = gen.ops_per_thread * (gen.thread_on[1] ? 2 : 1);
    for (int i = 0; i < resets; i++) begin
      reset_after.push_back(total * (i + 1) / (resets + 2) + $urandom_range(50));
    end
  endfunction

  // RESETS IN MID-TRAFFIC
  // Faults and the ops lost at a reset can leave fewer commits than planned, so a
  // reset still pending when the programs are done comes at once.
  function bit reset_due();
    bit programs_done = gen.done(0) && gen.done(1) && core.idle();
    if (script != null && script.reset_length != 0) return 1;
    if (resets_done >= reset_after.size() || !core.driving) return 0;
    if (core.ops_committed < reset_after[resets_done] && !programs_done) return 0;
    resets_done++;
    return 1;
  endfunction

  function int reset_cycles();
    int length = script != null ? script.reset_length : 0;
    if (script != null) script.reset_length = 0;
    return length != 0 ? length : $urandom_range(20, 2);
  endfunction

  // RUN
  task run();
    fork
      l2.run();
      ptw.run();
      forever begin
        @(posedge core_vif.clk);
        if (first_check && core.driving) check_first_ports();
        core.sample();
        if (filter_watch != null) filter_watch.sample();
        foreach (trace[t]) if (trace[t] != null) trace[t].check(core);
        regs.sample();
        pass_outside_writes();
        if (!measuring()) check_end();
        else if (core.stalled || l2.stuck) finished = 1;
        if (lk_cycle > cycle_budget() && !finished) begin
          fail($sformatf(
               "run ended after %0d cycles with %0d ops allocated and %0d waiting",
               cycle_budget(),
               core.outstanding(),
               core.pending[0].size() + core.pending[1].size()
               ));
          finished = 1;
        end
      end
      forever begin
        @(negedge core_vif.clk);
        if (first_ports != 0 && core_vif.rst_n === 1'b1 && !core.driving && core.edges_high == 2)
          plan_first_ports();
        if (xlat != null) xlat.step();
        core.drive();
        if (ptw.hold_pct != 0) release_held_walks();
        regs.drive();
      end
    join_none
    case (test)
      "perf": perf();
      "isolation": isolation();
      "filter": filter();
      "mdp_train": mdp_train();
      default: begin
        while (!drained && !finished) @(posedge core_vif.clk);
        if (!finished && regs.access_per_mille != 0) regs.final_check();
        finished = 1;
      end
    endcase
  endtask

  // Requests for the first cycle after reset, planned in the cycle before it. The
  // core allocates in that cycle as well.
  function void plan_first_ports();
    lk_sfence f = new();
    lk_reg_access read = new();
    f.thread = $urandom_range(1);
    f.va_valid = $urandom_range(1);
    f.va = gen.pool_page_va(f.thread, 0);
    if (first_ports[0]) core.sfences.push_back(f);
    read.addr = LK_REG_CONTROL;
    if (first_ports[1]) regs.queue.push_back(read);
    if (first_ports[2] && l2.shared_lines.size() != 0)
      l2.directed_snoop(l2.shared_lines[$urandom_range(l2.shared_lines.size() - 1)],
                        $urandom_range(1));
    first_check = 1;
  endfunction

  // Each request of the first cycle is offered in it, and the readies (checked by
  // the core model) take it.
  function void check_first_ports();
    first_check = 0;
    first_cycles_checked++;
    if (first_ports[2] && l2_vif.snp_valid !== 1'b1)
      fail("no snoop offered in the first cycle after reset");
    if (first_ports[0] && core_vif.sfence_valid !== 1'b1)
      fail("no SFENCE.VMA offered in the first cycle after reset");
    if (first_ports[1] && core_vif.reg_valid !== 1'b1)
      fail("no register access in the first cycle after reset");
    if (core_vif.alloc_valid === '0) fail("no alloc offered in the first cycle after reset");
  endfunction

  // HELD WALKS
  // A held walk is answered some cycles after a core flush discards ops waiting on
  // its page, all of them or the younger ones, or once no op waits on it any
  // more. The flush is the one the core drives in this cycle.
  function void release_held_walks();
    for (int t = 0; t < LK_THREADS; t++) begin
      int oldest = -1;
      int youngest = -1;
      int at;
      if (!ptw.walks[t].busy || !ptw.walks[t].held) continue;
      foreach (core.live[t][i]) begin
        if (!waits_on_page(core.live[t][i], ptw.walks[t].vpn)) continue;
        if (oldest < 0) oldest = i;
        youngest = i;
      end
      if (oldest < 0) begin
        ptw.answer_held(t, $urandom_range(40), "WALK_RELEASED_UNWAITED");
      end else if (core.drv_flush && core.drv_flush_thread == t) begin
        at = core.index_of(t, core.drv_flush_rob);
        if (at >= 0 && at <= oldest)
          ptw.answer_held(t, $urandom_range(40), "WALK_RELEASED_ON_FLUSH");
        else if (at >= 0 && at <= youngest)
          ptw.answer_held(t, $urandom_range(40), "WALK_RELEASED_ON_PARTIAL_FLUSH");
      end
    end
  endfunction

  // An issued load or store address, not yet complete, with a byte in the page.
  static function bit waits_on_page(lk_op op, bit [35:0] vpn);
    bit [63:0] last = op.va + 64'(op.bytes() - 1);
    bit issued;
    if (op.kind == LK_KIND_LOAD) issued = op.ld_done && !op.final_wb;
    else issued = op.needs_sta() && op.sta_done && !op.stc_done;
    return issued && (op.va[47:12] == vpn || last[47:12] == vpn);
  endfunction

  // A walk held to its limit (+PTW_FLUSH) stalls its thread for hold_max cycles
  // on purpose, so each one adds those cycles to the run's budget.
  function longint cycle_budget();
    longint held = ptw.count.exists("WALK_HELD_TO_LIMIT") ? ptw.count["WALK_HELD_TO_LIMIT"] : 0;
    return max_cycles + held * ptw.hold_max;
  endfunction

  function bit measuring();
    return test == "perf" || test == "isolation" || test == "filter" || test == "mdp_train";
  endfunction

  function void pass_outside_writes();
    while (l2.writes.size() != 0) model.outside_write(l2.writes.pop_front());
  endfunction

  // The run ends once every program has committed and the store buffer has had
  // time to drain, or at once when the watchdog fires.
  function void check_end();
    bit done = core.idle() && gen.done(0) && gen.done(1) && resets_done >= reset_after.size();
    if (script != null) done = done && script.over(lk_cycle);
    if (core.stalled || l2.stuck) finished = 1;
    if (!done) begin
      quiet_since = -1;
      return;
    end
    if (quiet_since < 0) quiet_since = lk_cycle;
    if (lk_cycle - quiet_since >= drain_cycles) drained = 1;
  endfunction

  // PERFORMANCE
  task wait_idle();
    while (!core.idle() && !core.stalled && !finished) @(posedge core_vif.clk);
  endtask

  task perf();
    longint loads_start;
    longint stores_start;
    while (!core.driving && !finished) @(posedge core_vif.clk);

    // Warm the lines, then let the store buffer drain.
    gen.perf_warm();
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);

    // Load to use, on idle pipes.
    gen.perf_chase();
    wait_idle();
    for (int i = 1; i < gen.chase.size(); i++) begin
      lk_op op = gen.chase[i];
      int   gap = int'(op.ld_cycle - gen.chase[i-1].ld_cycle);
      if (!op.ld_done) continue;
      if (gap > load_to_use) load_to_use = gap;
    end
    repeat (20) @(posedge core_vif.clk);

    // Throughput over the window, after a ramp.
    gen.perf_stream = 1;
    repeat (500) @(posedge core_vif.clk);
    loads_start  = core.loads_done;
    stores_start = core.stores_done;
    repeat (perf_cycles) @(posedge core_vif.clk);
    loads_per_cycle  = real'(core.loads_done - loads_start) / perf_cycles;
    stores_per_cycle = real'(core.stores_done - stores_start) / perf_cycles;
    gen.perf_stream  = 0;
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);
    finished = 1;
  endtask

  // Thread 0's loads and stores per cycle over the window, with the stream on.
  task thread0_rate(output real rate);
    longint start;
    gen.perf_stream = 1;
    repeat (500) @(posedge core_vif.clk);
    start = core.loads_by[0] + core.stores_by[0];
    repeat (perf_cycles) @(posedge core_vif.clk);
    rate = real'(core.loads_by[0] + core.stores_by[0] - start) / perf_cycles;
    gen.perf_stream = 0;
  endtask

  // Thread 0 runs the perf stream alone, then again while thread 1 misses on
  // every load, or with +STORE_SHARE while thread 1 runs the store stream.
  task isolation();
    while (!core.driving && !finished) @(posedge core_vif.clk);
    gen.perf_thread = '{1, 0};
    gen.perf_warm();
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);

    thread0_rate(isolation_solo);
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);

    if (store_sibling) gen.store_stream = 1;
    else gen.miss_stream = 1;
    repeat (1000) @(posedge core_vif.clk);
    $display("isolation: thread 1 holds %0d ops, %0d loads missed so far", core.live[1].size(),
             gen.miss_lines);
    begin
      longint thread1_loads = core.loads_by[1];
      longint thread1_stores = core.stores_by[1];
      thread0_rate(isolation_shared);
      $display("isolation: thread 1 completed %0d loads and %0d stores during the shared window",
               core.loads_by[1] - thread1_loads, core.stores_by[1] - thread1_stores);
    end
    gen.miss_stream  = 0;
    gen.store_stream = 0;
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);
    finished = 1;
  endtask

  // FILTER AND VIOLATION MEASUREMENT
  task read_filter_counts(output longint probes, output longint needless);
    bit [31:0] value;
    probes   = 0;
    needless = 0;
    for (int t = 0; t < 2; t++) begin
      regs.read(lk_reg_agent::counter_addr(t, LK_CNT_FLT_PROBES), value);
      probes += value;
      regs.read(lk_reg_agent::counter_addr(t, LK_CNT_NEEDLESS), value);
      needless += value;
    end
  endtask

  task wait_for(ref lk_op ops[$], input int what, input int limit);
    for (int waited = 0; waited < limit && !finished; waited++) begin
      bit all = 1;
      foreach (ops[i]) begin
        if (what == 0 && !(ops[i].allocated && ops[i].final_wb)) all = 0;
        if (what == 1 && !ops[i].stc_done) all = 0;
      end
      if (all) return;
      @(posedge core_vif.clk);
    end
  endtask

  // Both threads hold their loads in the LQ while the older stores of both
  // threads resolve in random order. The two threads' 25 store-kind ops each fit
  // the SQ together. The counters are read around the store addresses alone,
  // because the drains that follow probe the other thread while its loads
  // commit, below the stated occupancy.
  task filter_round(int loads, int stores_count);
    longint probes_start;
    longint needless_start;
    longint probes_end;
    longint needless_end;
    lk_op blocker[2];
    lk_op stores[$];
    lk_op load_ops[2][$];
    lk_op all_loads[$];
    for (int t = 0; t < 2; t++) begin
      lk_op made[$];
      gen.filter_round(t, loads, stores_count, blocker[t], stores, made);
      load_ops[t] = made;
    end
    for (int t = 0; t < 2; t++) foreach (load_ops[t][i]) all_loads.push_back(load_ops[t][i]);
    wait_for(all_loads, 0, 1000);

    // The previous round's stores can still be draining, and each write probes
    // the sibling's filter. A probe between the counter reads and the start of the
    // watch would be counted by one side only, so the store buffer empties first
    // and its last probes pass the probe queue.
    for (int waited = 0; waited < 2000 && !finished; waited++) begin
      if (core.model.pending[0].size() == 0 && core.model.pending[1].size() == 0) break;
      @(posedge core_vif.clk);
    end
    repeat (32) @(posedge core_vif.clk);

    read_filter_counts(probes_start, needless_start);
    filter_watch.counting = 1;
    stores.shuffle();
    foreach (stores[i]) begin
      stores[i].delay = 0;
      repeat ($urandom_range(3)) @(posedge core_vif.clk);
    end
    wait_for(stores, 1, 1000);
    filter_watch.counting = 0;
    read_filter_counts(probes_end, needless_end);
    filter_probes += probes_end - probes_start;
    filter_needless += needless_end - needless_start;
    for (int t = 0; t < 2; t++) blocker[t].data_delay = 0;
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);
  endtask

  // A load runs ahead of an older store to its bytes, and the store's address
  // resolves after the load has written back.
  task violation_measure();
    lk_op store = gen.fixed(0, LK_KIND_STORE, gen.filter_line(0, 1, 5) + 64'h8,
                            {$urandom, $urandom});
    lk_op load = gen.fixed(0, LK_KIND_LOAD, store.va, 0);
    store.delay = 40;
    load.run_ahead = 1;
    gen.queued[0].push_back(store);
    gen.queued[0].push_back(load);
    for (int waited = 0; waited < 500 && !store.sta_done; waited++) @(posedge core_vif.clk);
    if (!load.final_wb || load.wb_cycle >= store.sta_cycle)
      fail("the run-ahead load did not write back before the store address");
    repeat (40) @(posedge core_vif.clk);
    if (core.last_viol_cycle > store.sta_cycle)
      violation_latency = int'(core.last_viol_cycle - (store.sta_cycle + 1));
  endtask

  task filter();
    int rounds = knob("ROUNDS", 32);
    while (!core.driving && !finished) @(posedge core_vif.clk);
    gen.filter_warm();
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);

    for (int round = 0; round < rounds && !finished; round++) filter_round(FILTER_RESIDENT, 24);
    if (filter_probes != 0) needless_pct = 100.0 * filter_needless / filter_probes;

    violation_measure();
    wait_idle();
    repeat (drain_cycles) @(posedge core_vif.clk);
    finished = 1;
  endtask

  // DEPENDENCE PREDICTOR TRAINING
  // Thread 0 runs the loop body once per iteration, and each iteration drains
  // before the next, so that every violation and prediction belongs to one.
  // With +SIBLING=1 thread 1 then runs the same loop from the same PCs on a line
  // of its own. The predictor's tables are tagged by thread, so thread 0's
  // training must not predict thread 1's first iteration.
  task mdp_train();
    bit [31:0] control;
    while (!core.driving && !finished) @(posedge core_vif.clk);

    regs.read(LK_REG_CONTROL, control);
    if (!mdp_enable) begin
      regs.write(LK_REG_CONTROL, control & ~(32'h1 << LK_CTRL_MDP_EN));
      regs.read(LK_REG_CONTROL, control);
    end
    if (control[LK_CTRL_MDP_EN] != mdp_enable)
      fail($sformatf("CONTROL reads 0x%08h with the predictor meant to be %s", control,
                     mdp_enable ? "on" : "off"));

    for (int t = 0; t < (mdp_sibling ? 2 : 1) && !finished; t++) begin
      // Warm the line, so that a load ahead of its store hits rather than waiting
      // on a fill, and start long after the SSIT sweep that follows reset.
      lk_op warm = gen.fixed(t, LK_KIND_LOAD, gen.mdp_va(t), 0);
      gen.queued[t].push_back(warm);
      wait_idle();
      repeat (drain_cycles) @(posedge core_vif.clk);

      for (int i = 0; i < mdp_iterations && !finished; i++) begin
        lk_op store;
        lk_op load;
        gen.mdp_iteration(t, mdp_store_delay, store, load);
        wait_idle();
        if (core.stalled) break;
        mdp_record(t, i, store, load);
      end
    end
    repeat (drain_cycles) @(posedge core_vif.clk);
    finished = 1;
  endtask

  // Follows the load through the copies that ran again after a violation.
  function void mdp_record(int t, int i, lk_op store, lk_op load);
    string name = $sformatf("t%0d iteration %0d", t, i);
    bit violated = 0;
    int runs = 0;
    for (lk_op run = load; run != null; run = run.rerun) begin
      runs++;
      violated |= run.violated;
      if (run.pred_valid && run.pred_store != store)
        fail($sformatf("%s: the load's prediction names SQ %0d, its store holds SQ %0d", name,
                       run.pred_store == null ? -1 : run.pred_store.sq, store.sq));
    end
    if (!load.ld_done || !store.sta_done) fail($sformatf("%s did not issue", name));
    else if (!load.pred_valid && load.ld_cycle >= store.sta_cycle)
      fail($sformatf("%s: the unpredicted load issued after its store's address", name));
    else if (load.pred_valid && core.follow_pred && load.ld_cycle <= store.sta_cycle)
      fail($sformatf("%s: the predicted load issued before its store's address", name));
    $display("MDP %s: violated=%0d predicted=%0d runs=%0d ld=%0d sta=%0d", name, violated,
             load.pred_valid, runs, load.ld_cycle - load.alloc_cycle,
             store.sta_cycle - store.alloc_cycle);
    mdp_violated[t].push_back(violated);
    mdp_predicted[t].push_back(load.pred_valid);
  endfunction

  // With the predictor on, the first iteration of each thread meets no entry of
  // its own thread and violates. One training then predicts every later
  // iteration, whose load waits for the store's address and never violates. With
  // the predictor off no iteration is predicted and every one violates.
  function void mdp_report();
    int half = mdp_iterations / 2;
    if (mdp_iterations < 2) fail("the loop needs at least two iterations");
    for (int t = 0; t < (mdp_sibling ? 2 : 1); t++) begin
      int first_half = 0;
      int second_half = 0;
      int predicted = 0;
      foreach (mdp_violated[t][i]) begin
        if (i < half) first_half += mdp_violated[t][i];
        else second_half += mdp_violated[t][i];
        predicted += mdp_predicted[t][i];
      end
      $display("MDP t%0d violations_first_half=%0d violations_second_half=%0d predicted=%0d", t,
               first_half, second_half, predicted);
      if (mdp_violated[t].size() != mdp_iterations)
        fail($sformatf("t%0d: %0d of %0d iterations ran", t, mdp_violated[t].size(),
                       mdp_iterations));
      foreach (mdp_violated[t][i]) begin
        bit expect_predicted = mdp_enable && i != 0;
        if (mdp_predicted[t][i] != expect_predicted)
          fail($sformatf("t%0d iteration %0d: predicted=%0d, expected %0d", t, i,
                         mdp_predicted[t][i], expect_predicted));
        if (mdp_violated[t][i] == expect_predicted)
          fail($sformatf("t%0d iteration %0d: violated=%0d, expected %0d", t, i,
                         mdp_violated[t][i], !expect_predicted));
      end
    end
  endfunction

  // END OF TEST
  function void finish();
    int total;
    $display(
        "core: %0d cycles, %0d committed, %0d loads and %0d stores complete, %0d replays, %0d flushes, %0d violations, %0d exceptions, %0d ordered, %0d resets",
        lk_cycle, core.ops_committed, core.loads_done, core.stores_done, core.replays,
        core.flushes, core.violations, core.exceptions, core.ordered_done, core.resets_seen);
    core.report();
    if (core.viol_transfers && core.viol_meet_count() == 0)
      fail("+VIOL_TRANSFERS: no core flush met a violation of its thread");
    if (!core.idle())
      fail($sformatf(
           "the run ends with %0d ops allocated and %0d waiting for alloc",
           core.outstanding(),
           core.pending[0].size() + core.pending[1].size()
           ));
    // A case passes on its own checks and the reference model's loads and
    // ordered values, so a case without a load still counts.
    if (script != null) begin
      script.finish(model.checked + model.lr_checked + model.amo_checked + model.sc_success +
                    model.sc_failed + model.fences_checked);
      script.report();
    end
    if (test == "perf") begin
      $display("PERF loads_per_cycle=%0.3f stores_per_cycle=%0.3f", loads_per_cycle,
               stores_per_cycle);
      $display("PERF load_to_use=%0d", load_to_use);
      if (loads_per_cycle < 1.85)
        fail($sformatf("%0.3f loads per cycle, below 1.85", loads_per_cycle));
      if (stores_per_cycle < 0.9)
        fail($sformatf("%0.3f stores per cycle, below 0.9", stores_per_cycle));
      if (load_to_use != 4) fail($sformatf("load to use %0d cycles, expected 4", load_to_use));
    end
    if (test == "isolation") begin
      real ratio = isolation_solo > 0 ? isolation_shared / isolation_solo : 0.0;
      string name = store_sibling ? "isolation_store" : "isolation";
      $display("PERF %s_solo=%0.3f %s_shared=%0.3f %s_ratio=%0.3f", name, isolation_solo, name,
               isolation_shared, name, ratio);
      if (ratio < 0.85)
        fail($sformatf("thread 0 keeps %0.1f %% of its solo throughput, below 85 %%", ratio * 100));
    end
    if (test == "filter") begin
      $display("filter: %0d probes, %0d needless searches", filter_probes, filter_needless);
      filter_watch.report();
      $display("PERF needless_search_pct=%0.2f", needless_pct);
      $display("PERF violation_latency=%0d", violation_latency);
      if (filter_probes == 0) fail("the register block counted no filter probe");
      if (filter_watch.probes != filter_probes)
        fail($sformatf("the register block counted %0d filter probes, the ports show %0d",
                       filter_probes, filter_watch.probes));
      if (filter_watch.resident_min != FILTER_RESIDENT || filter_watch.resident_max != FILTER_RESIDENT)
        fail($sformatf("measured probes saw %0d to %0d resident lines, not %0d",
                       filter_watch.resident_min, filter_watch.resident_max, FILTER_RESIDENT));
      else if (needless_pct > 4.0)
        fail($sformatf("%0.2f %% of filter probes searched needlessly, above 4 %%", needless_pct));
      if (violation_latency < 0) fail("the store-load violation was not reported");
      else if (violation_latency > 3)
        fail($sformatf("violation %0d cycles after the store address resolved, above 3",
                       violation_latency));
    end
    if (test == "mdp_train") mdp_report();
    regs.report();
    if (first_ports)
      $display("reset: %0d first cycles with every port offered", first_cycles_checked);
    if (xlat != null) begin
      xlat.report();
      xlat_faults.report();
    end
    foreach (trace[t]) if (trace[t] != null) trace[t].report();
    l2.report();
    ptw.report();
    if (ptw.hold_pct != 0 && !ptw.count.exists("WALK_RELEASED_ON_FLUSH"))
      fail("+PTW_FLUSH: no held walk was answered after a flush of every op waiting on it");
    if (l2.busy_pct != 0 && !l2.count.exists("REQ_BEHIND_ROUND"))
      fail("+L2_BUSY: the L2 model took no request for a line in another core's round");
    if (xlat != null && xlat.walk_error_pct != 0 && !ptw.count.exists("WALK_INJECTED_FAULT"))
      fail("+PTW_ERR: the walker answered no walk with an injected fault");
    model.report();
    if (core.stores_committed != 0 && model.l1_writes == 0)
      fail($sformatf(
           "%0d stores committed, but the L1 write monitor saw no write into the L1",
           core.stores_committed
           ));
    total = errors + core.errors + model.errors + regs.errors + l2.errors +
        (script != null ? script.errors : 0);
    foreach (trace[t]) if (trace[t] != null) total += trace[t].errors;
    if (script == null && model.checked == 0) fail("the reference model checked no load");
    else if (total == 0) $display("TEST PASSED");
  endfunction
endclass

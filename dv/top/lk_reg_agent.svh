class lk_reg_access;
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  longint cycle = -1;  // cycle in which the access was driven
  bit done;
  bit [31:0] rdata;
endclass

// Drives the register port, checks every read against a model of the register
// note, and counts the port events behind the counters that the note defines
// exactly.
class lk_reg_agent;
  localparam int COUNTERS = 16;
  localparam int HISTORY = 16;  // cycles of cumulative event counts kept
  localparam bit [31:0] CONTROL_MASK = 32'h001f_0301;
  localparam bit [31:0] CONTROL_RESET = 32'h0014_0001;

  virtual lk_core_if vif;
  lk_core core;

  // KNOBS
  int access_per_mille = 0;  // random accesses per thousand cycles
  int write_pct = 20;  // share of random accesses that write
  bit reset_accesses = 0;  // accesses around every reset release
  int start_control = -1;  // CONTROL written in the first cycle after every reset
  bit start_written;
  bit [31:0] config_value;

  // STATE
  lk_reg_access queue[$];  // accesses asked for by the tests
  lk_reg_access driven;  // driven in the current cycle
  lk_reg_access waiting;  // read whose data comes in this cycle
  bit [31:0] control;
  bit [31:0] last_rdata;
  int edges_high;
  int release_variant;
  bit [31:0] release_control;  // CONTROL expected after the current release

  // EVENT ACCOUNTING
  // Cumulative port events per thread and counter since reset, by cycle. A read in
  // r sees the events presented up to r-2. After a write in w the counter is the
  // written value plus the events presented from w-1 on.
  longint total[2][COUNTERS];
  longint history[HISTORY][2][COUNTERS];
  bit written[2][COUNTERS];
  longint write_cycle[2][COUNTERS];
  bit [31:0] write_value[2][COUNTERS];
  longint write_base[2][COUNTERS];
  longint write_base_early[2][COUNTERS];  // events up to w-3
  longint write_base_late[2][COUNTERS];  // events up to w-1
  bit [31:0] last_seen[2][COUNTERS];
  bit seen[2][COUNTERS];
  longint stores_committed[2];
  longint stores_at_write[2];

  // COUNTS
  int reads_checked;
  int writes_done;
  int exact_checks;
  int ignored_checks;
  int errors;

  function new(virtual lk_core_if vif, lk_core core);
    this.vif  = vif;
    this.core = core;
    control   = CONTROL_RESET;
    clear_events();
  endfunction

  function void fail(string message);
    errors++;
    $error("cycle %0d: registers: %s", lk_cycle, message);
  endfunction

  function void clear_events();
    for (int t = 0; t < 2; t++) begin
      stores_committed[t] = 0;
      for (int k = 0; k < COUNTERS; k++) begin
        total[t][k] = 0;
        written[t][k] = 0;
        seen[t][k] = 0;
        for (int h = 0; h < HISTORY; h++) history[h][t][k] = 0;
      end
    end
  endfunction

  static function bit [11:0] counter_addr(int t, int k);
    return 12'(LK_REG_CNT_BASE + t * 'h40 + k * 4);
  endfunction

  // Cumulative events presented up to the end of cycle c.
  function longint events_by(int t, int k, longint c);
    if (c < lk_cycle - HISTORY + 1) begin
      fail($sformatf("event history for cycle %0d is gone", c));
      return 0;
    end
    if (c >= lk_cycle) return total[t][k];
    return history[int'(c%HISTORY)][t][k];
  endfunction

  // TEST ACCESSES
  task read(bit [11:0] addr, output bit [31:0] data);
    lk_reg_access a = new();
    a.addr = addr;
    queue.push_back(a);
    while (!a.done) @(posedge vif.clk);
    data = a.rdata;
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    lk_reg_access a = new();
    a.write = 1;
    a.addr  = addr;
    a.wdata = data;
    queue.push_back(a);
    while (!a.done) @(posedge vif.clk);
  endtask

  // DRIVE, at the falling edge
  function void drive();
    lk_reg_access a;
    driven = null;
    if (vif.rst_n !== 1'b1) return;
    if (!core.active()) begin
      if (reset_accesses) drive_release();
      return;
    end
    if (start_control >= 0 && !start_written) begin
      start_written = 1;
      a = new();
      a.write = 1;
      a.addr = LK_REG_CONTROL;
      a.wdata = start_control;
    end else if (queue.size() != 0) a = queue.pop_front();
    else if (access_per_mille != 0 && $urandom_range(999) < access_per_mille) a = random_access();
    if (a == null) return;
    put(a);
  endfunction

  function void put(lk_reg_access a);
    a.cycle = lk_cycle;
    driven  = a;
    vif.reg_valid <= 1'b1;
    vif.reg_write <= a.write;
    vif.reg_addr  <= a.addr;
    vif.reg_wdata <= a.wdata;
  endfunction

  // Accesses sampled at E1 and E2 must be ignored and those sampled at E3 taken.
  // Variant 0 writes CONTROL and a counter at E1 and E2 and CONTROL again at E3.
  // Variant 1 writes at E2 only and reads CONTROL at E3.
  function void drive_release();
    lk_reg_access a = new();
    int edge_next = core.edges_high + 1;
    if (edge_next == 1) begin
      release_variant = $urandom_range(1);
      release_control = CONTROL_RESET;
    end
    a.addr  = LK_REG_CONTROL;
    a.write = 1;
    a.wdata = $urandom;
    if (release_variant == 0) begin
      if (edge_next == 1) begin
        a.addr  = counter_addr($urandom_range(1), $urandom_range(COUNTERS - 1));
        a.wdata = 32'h5555_0000 | 32'($urandom_range(16'hffff));
      end
      if (edge_next == 3) release_control = a.wdata & CONTROL_MASK;
    end else begin
      if (edge_next == 1) return;
      if (edge_next == 3) a.write = 0;
    end
    put(a);
  endfunction

  function lk_reg_access random_access();
    lk_reg_access a = new();
    int roll = $urandom_range(99);
    if (roll < write_pct) begin
      a.write = 1;
      if ($urandom_range(3) == 0) begin
        a.addr  = counter_addr($urandom_range(1), $urandom_range(COUNTERS - 1));
        a.wdata = $urandom_range(1) ? 32'h0 : {1'b0, 31'($urandom)};
      end else begin
        a.addr  = $urandom_range(9) == 0 ? LK_REG_CONFIG : LK_REG_CONTROL;
        a.wdata = $urandom;
      end
    end else if (roll < write_pct + 5) begin
      // Unmapped and misaligned addresses read zero.
      a.addr = $urandom_range(1) ? 12'(LK_REG_CNT_BASE + 'h80 + $urandom_range(11'h6ff)) :
          12'(LK_REG_CONTROL + $urandom_range(3, 1));
      if (a.addr[1:0] == 0 && a.addr < 12'h180) a.addr = 12'h00c;
    end else if (roll < write_pct + 10) begin
      case ($urandom_range(2))
        0: a.addr = LK_REG_CONFIG;
        1: a.addr = LK_REG_CONTROL;
        default: a.addr = LK_REG_STATUS;
      endcase
    end else begin
      a.addr = counter_addr($urandom_range(1), $urandom_range(COUNTERS - 1));
    end
    return a;
  endfunction

  // SAMPLE, after each rising edge
  function void sample ();
    longint now = lk_cycle;
    if (vif.rst_n !== 1'b1) begin
      on_reset();
      return;
    end
    if (waiting != null) take_read(waiting, now);
    else if (core.active() && vif.reg_rdata !== last_rdata)
      fail($sformatf(
           "reg_rdata changed to 0x%08h without a read, held 0x%08h", vif.reg_rdata, last_rdata));
    waiting = null;
    if (!core.active()) edges_high = core.edges_high;
    count_events(now);
    if (driven != null) begin
      lk_reg_access a = driven;
      driven = null;
      if (!core.active()) begin
        // Sampled at E1 or E2, so ignored. A read here returns nothing.
        a.done = 1;
        ignored_checks++;
      end else if (a.write) begin
        take_write(a, now);
        a.done = 1;
      end else begin
        waiting = a;
      end
    end
  endfunction

  function void on_reset();
    if (waiting != null) waiting.done = 1;
    foreach (queue[i]) queue[i].done = 1;
    queue.delete();
    waiting = null;
    driven = null;
    control = CONTROL_RESET;
    start_written = 0;
    last_rdata = 0;
    clear_events();
  endfunction

  function void take_write(lk_reg_access a, longint now);
    writes_done++;
    if (a.addr == LK_REG_CONTROL) control = a.wdata & CONTROL_MASK;
    if (a.addr == LK_REG_CONTROL && core.edges_high == 3 && !core.driving)
      $display("cycle %0d: registers: CONTROL written 0x%08h at the release", now, control);
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (a.addr != counter_addr(t, k)) continue;
        written[t][k] = 1;
        write_cycle[t][k] = now;
        write_value[t][k] = a.wdata;
        write_base[t][k] = events_by(t, k, now - 2);
        write_base_early[t][k] = events_by(t, k, now - 3);
        write_base_late[t][k] = events_by(t, k, now - 1);
        seen[t][k] = 0;
        if (k == LK_CNT_STORES) stores_at_write[t] = stores_committed[t];
      end
    end
  endfunction

  // Reads are checked exactly where the register note and the ports fix the
  // value, and otherwise for bounds and monotonic counts.
  function void take_read(lk_reg_access a, longint now);
    bit [31:0] data = vif.reg_rdata;
    longint read_at = a.cycle;
    a.rdata = data;
    a.done = 1;
    last_rdata = data;
    reads_checked++;
    if (a.addr == LK_REG_CONFIG) begin
      expect_value(a, config_value);
      return;
    end
    if (a.addr == LK_REG_CONTROL) begin
      expect_value(a, control);
      return;
    end
    // The full-search mode follows the filter's own counts, which the ports do
    // not show, so only the bits above the threads are checked.
    if (a.addr == LK_REG_STATUS) begin
      exact_checks++;
      if (vif.reg_rdata[31:2] !== 30'h0)
        fail($sformatf("read of STATUS in cycle %0d returned 0x%08h, reserved bits set", a.cycle,
                       vif.reg_rdata));
      return;
    end
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (a.addr == counter_addr(t, k)) begin
          check_counter(t, k, read_at, data);
          return;
        end
      end
    end
    expect_value(a, 0);
  endfunction

  function void expect_value(lk_reg_access a, bit [31:0] want);
    exact_checks++;
    if (vif.reg_rdata !== want)
      fail($sformatf(
           "read of 0x%03h in cycle %0d returned 0x%08h, expected 0x%08h",
           a.addr,
           a.cycle,
           vif.reg_rdata,
           want
           ));
  endfunction

  function void check_counter(int t, int k, longint r, bit [31:0] data);
    bit [31:0] base = written[t][k] ? write_value[t][k] : 0;
    longint from = written[t][k] ? write_base[t][k] : 0;
    string name = $sformatf("counter %0d of thread %0d read in cycle %0d", k, t, r);
    if (seen[t][k] && data < last_seen[t][k])
      fail($sformatf("%s went back from %0d to %0d", name, last_seen[t][k], data));
    seen[t][k] = 1;
    last_seen[t][k] = data;
    if (k == LK_CNT_LOADS || (k >= LK_CNT_REPLAY_BANK && k <= LK_CNT_REPLAY_PROBE) ||
        k == LK_CNT_VIOLATIONS) begin
      bit [31:0] want = base + 32'(events_by(t, k, r - 2) - from);
      exact_checks++;
      if (data != want) fail($sformatf("%s is %0d, the ports gave %0d", name, data, want));
    end else if (k == LK_CNT_FLUSHES) begin
      // The flush controller may present its kill one cycle after the flush, which
      // moves both ends of the count by one cycle.
      longint low = events_by(t, k, r - 3) - (written[t][k] ? write_base_late[t][k] : 0);
      longint high = events_by(t, k, r - 2) - (written[t][k] ? write_base_early[t][k] : 0);
      if (low < 0) low = 0;
      exact_checks++;
      if (longint'(data - base) < low || longint'(data - base) > high)
        fail($sformatf(
             "%s is %0d, the ports gave %0d to %0d", name, data, base + 32'(low), base + 32'(high)
             ));
    end else if (k == LK_CNT_STORES) begin
      bit [31:0] high = base + 32'(stores_committed[t] - (written[t][k] ? stores_at_write[t] : 0));
      if (!written[t][k] && data > high)
        fail($sformatf("%s is %0d, above the %0d stores committed", name, data, high));
    end
    if (written[t][k] && data < base)
      fail($sformatf(
           "%s is %0d, below the %0d written in cycle %0d", name, data, base, write_cycle[t][k]));
  endfunction

  // Port events of the cycle that just ended, presented to the block in it.
  function void count_events(longint now);
    if (vif.rst_n === 1'b1 && core.driving) begin
      bit flushed[2] = '{0, 0};
      for (int p = 0; p < LK_LD_PIPES; p++) begin
        int t;
        int outcome;
        if (vif.wb_valid[p] !== 1'b1) continue;
        t = vif.wb_thread[p];
        outcome = vif.wb_outcome[p*LK_OUTCOME_W+:LK_OUTCOME_W];
        if (outcome == LK_OUT_HIT || outcome == LK_OUT_FWD_SQ || outcome == LK_OUT_FWD_SB)
          total[t][LK_CNT_LOADS]++;
        else if (outcome == LK_OUT_REPLAY)
          total[t][LK_CNT_REPLAY_BANK+int'(vif.wb_reason[p*LK_REASON_W+:LK_REASON_W])]++;
      end
      if (vif.viol_valid === 1'b1) begin
        total[vif.viol_thread][LK_CNT_VIOLATIONS]++;
        flushed[vif.viol_thread] = 1;
      end
      if (vif.flush_valid === 1'b1) flushed[vif.flush_thread] = 1;
      for (int t = 0; t < 2; t++) if (flushed[t]) total[t][LK_CNT_FLUSHES]++;
      for (int lane = 0; lane < LK_CMT_LANES; lane++) begin
        if (vif.cmt_valid[lane] === 1'b1 &&
            vif.cmt_kind[lane*LK_KIND_W+:LK_KIND_W] == LK_KIND_STORE)
          stores_committed[vif.cmt_thread[lane]]++;
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < COUNTERS; k++) history[int'(now%HISTORY)][t][k] = total[t][k];
    end
  endfunction

  // At the end of a run the store buffer has drained, so STORES is exact.
  task final_check();
    bit [31:0] data;
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        read(counter_addr(t, k), data);
        if (k == LK_CNT_STORES && !written[t][k] && data != 32'(stores_committed[t]))
          fail($sformatf(
               "STORES of thread %0d is %0d at the end, %0d stores were committed",
               t,
               data,
               stores_committed[t]
               ));
      end
    end
  endtask

  function void report();
    $display("registers: %0d reads checked (%0d exactly), %0d writes, %0d accesses in reset",
             reads_checked, exact_checks, writes_done, ignored_checks);
    if (errors != 0) $error("registers: %0d errors", errors);
  endfunction
endclass

class dc_env;
  `include "lk_defs.vh"

  virtual dc_if vif;
  dc_mem mem;
  dc_l2 l2;
  dc_sb_agent sb;
  dc_ld_agent ld;

  // SETTINGS
  int lev_stall_pct = 10;
  int probe_drain_pct = 40;
  longint lev_stall_until;
  int snoop_bound = 400;
  int random_store_permille = 0;
  int random_threads = 3;
  bit [33:0] pool[$];
  bit [1:0] active_setting = 2'b11;
  int active_toggle_permille = 0;

  // MONITOR STATE
  dc_snoop lev_expect[$];
  int probe_occupancy;
  bit lev_ready_q;
  int since_reset;
  int free_pending;
  int free_id;
  bit free_optional;
  bit skip_count;
  bit [1:0] active_q;
  int prev_map[2];
  bit quota_stable[2];
  int max_mshr_count[2];
  int evictions;
  bit [33:0] eviction_lines[$];
  int snoop_levs;
  longint snp_offer_since;

  function new(virtual dc_if vif);
    this.vif = vif;
    mem = new();
    l2 = new(vif, mem);
    sb = new(vif, mem, l2);
    ld = new(vif, mem, l2, sb);
    free_pending = -2;
  endfunction

  // Reset drops every transaction, and the L1 loses its dirty lines.
  function void reset();
    l2.reset();
    sb.reset();
    ld.reset();
    mem.lose_l1();
    lev_expect.delete();
    probe_occupancy = 0;
    since_reset = 0;
    free_pending = -2;
    quota_stable = '{0, 0};
  endfunction

  function void check_reset_outputs();
    if (vif.dc_sb_lock_ready !== 0 || vif.dc_sb_wr_ready !== 0 || vif.dc_sb_own_ready !== 0 || vif.snp_ready !== 0)
      dc_log::error($sformatf("ready high in reset (lock %b write %b own %b snoop %b)", vif.dc_sb_lock_ready,
                              vif.dc_sb_wr_ready, vif.dc_sb_own_ready, vif.snp_ready));
    if (vif.l2_req_valid !== 0 || vif.snp_rsp_valid !== 0 || vif.dc_sb_lock_rsp_valid !== 0 ||
        vif.dc_sb_wr_done_valid !== 0 || vif.dc_sb_own_done_valid !== 0 || vif.dc_sb_lev_valid !== 0 ||
        vif.dc_sbw_valid !== 0 || vif.dc_fill_done_valid !== 0 || vif.dc_mshr_free !== 0)
      dc_log::error("output valid high in reset");
  endfunction

  // SAMPLE AT THE RISING EDGE
  function void sample();
    int grantack_id = -1;
    if (!vif.rst_n) begin
      check_reset_outputs();
      since_reset = 0;
      return;
    end
    since_reset++;
    if (since_reset == 1) check_reset_outputs();
    if (since_reset == 2 && !(vif.dc_sb_lock_ready && vif.dc_sb_wr_ready && vif.dc_sb_own_ready == 2'b11 && vif.snp_ready))
      dc_log::error($sformatf("ready low in the first cycle after reset (lock %b write %b own %b snoop %b)",
                              vif.dc_sb_lock_ready, vif.dc_sb_wr_ready, vif.dc_sb_own_ready, vif.snp_ready));
    if (since_reset == 1) return;
    check_known();

    for (int t = 0; t < 2; t++) begin
      if (vif.thread_active[t] != active_q[t]) ld.active_same[t] = 0;
      else ld.active_same[t]++;
    end
    active_q = vif.thread_active;

    ld.sample_s4();
    ld.sample_s3();

    // An MSHR granted S with an ownership request waiting may go on with an UPGRADE under the same id.
    skip_count = 0;
    if (free_optional) begin
      if ($countones(vif.dc_mshr_free) > 1) dc_log::error($sformatf("dc_mshr_free %b", vif.dc_mshr_free));
      if (vif.dc_mshr_free != 0) begin
        ld.mshr_freed(free_id);
        skip_count = 1;
      end
    end else if (free_pending != -2) begin
      if ($countones(vif.dc_mshr_free) != 1 || free_pending >= 0 && !vif.dc_mshr_free[free_pending])
        dc_log::error($sformatf("dc_mshr_free %b in the cycle after a GRANTACK of thread %0d", vif.dc_mshr_free,
                                free_pending));
    end else if (vif.dc_mshr_free != 0) dc_log::error($sformatf("dc_mshr_free %b without a GRANTACK", vif.dc_mshr_free));
    free_optional = 0;

    if (vif.snp_valid && vif.snp_ready) lev_expect.push_back(l2.snp_cur);
    if (vif.snp_rsp_valid && vif.snp_rsp_ready && vif.snp_rsp_opcode == LK_SNPRSP_GRANTACK) grantack_id = vif.snp_rsp_id;
    else if (vif.snp_rsp_valid && vif.snp_rsp_ready && l2.snp_wait.size() != 0) begin
      bit [33:0] line = l2.snp_wait[0].line;
      if (sb.locked(line))
        dc_log::error($sformatf("snoop of line %h answered while a drain holds its lock (granted in cycle %0d)", line,
                                sb.locked_from[line]));
      for (int t = 0; t < 2; t++)
      if (vif.sb_dc_hold_valid[t] && vif.sb_dc_hold_line[t*34+:34] == line && dc_log::cycle > sb.hold_start[t])
        dc_log::error($sformatf("snoop of line %h answered during the LR hold of thread %0d", line, t));
      if (vif.snp_rsp_opcode == LK_SNPRSP_ACK || vif.snp_rsp_beat) sb.ended_with_snoop.delete(line);
    end
    if (vif.l2_req_valid && vif.l2_req_ready && l2.putm_open < 0) begin
      if (vif.l2_req_opcode inside {LK_L2_GETS, LK_L2_GETM, LK_L2_UPGRADE})
        ld.request_seen(vif.l2_req_id, vif.l2_req_opcode, vif.l2_req_line);
      if (vif.l2_req_opcode == LK_L2_PUTM) begin
        bit [33:0] line = vif.l2_req_line;
        if (sb.locked(line)) dc_log::error($sformatf("PUTM of line %h while a drain holds its lock", line));
        for (int t = 0; t < 2; t++)
        if (vif.sb_dc_hold_valid[t] && vif.sb_dc_hold_line[t*34+:34] == line && dc_log::cycle > sb.hold_start[t])
          dc_log::error($sformatf("PUTM of line %h during the LR hold of thread %0d", line, t));
      end
    end

    if (grantack_id >= 0 && grantack_id < 12 && l2.id_state[grantack_id] == 2 && l2.id_data[grantack_id] &&
        l2.id_grant[grantack_id] == LK_MESI_S && sb.own_out.exists(l2.id_line[grantack_id])) begin
      free_optional = 1;
      free_id = grantack_id;
    end
    l2.sample();
    if (grantack_id >= 0 && !free_optional) ld.mshr_freed(grantack_id);
    sb.sample();
    if (vif.dc_fill_done_valid) ld.fill_done(vif.dc_fill_done_mshr);
    if (vif.dc_sb_lev_valid) line_event(vif.dc_sb_lev_line, vif.dc_sb_lev_inv);
    ld.sample_s2();

    lev_ready_q = vif.dis_lev_ready;
    check_mshr_count();
    check_snoop_progress();
    foreach (l2.lines[line])
    if (l2.lines[line].putm_event_due != 0 && dc_log::cycle > l2.lines[line].putm_event_due) begin
      l2.line_error(line, $sformatf("PUTM of line %h without a line event", line));
      l2.lines[line].putm_event_due = 0;
    end
    free_pending = free_optional ? -2 : l2.free_expected;
    l2.free_expected = -2;
    if (dc_log::cycle % 256 == 0) ld.check_progress();
  endfunction

  // Control outputs are reset state and never unknown after reset.
  function void check_known();
    if ($isunknown({vif.l2_req_valid, vif.snp_ready, vif.snp_rsp_valid, vif.dc_sb_lock_ready, vif.dc_sb_wr_ready,
                    vif.dc_sb_own_ready, vif.dc_sb_lock_rsp_valid, vif.dc_sb_wr_done_valid, vif.dc_sb_own_done_valid,
                    vif.dc_sb_lev_valid, vif.dc_sbw_valid, vif.dc_fill_done_valid, vif.dc_mshr_free, vif.dc_mshr_count,
                    vif.dc_ld_hit_s3, vif.dc_sb_hold_snoop, vif.dc_sb_bank_busy}))
      dc_log::error("unknown value on a valid, ready or count output of the L1");
    for (int p = 0; p < 2; p++)
    if (ld.s4[p] != null && $isunknown({vif.dc_ld_replay_s4[p], vif.dc_ld_replay_s4[p] ? vif.dc_ld_reason_s4[p*3+:3] :
                                        3'b0}))
      dc_log::error($sformatf("unknown stage 4 outcome on pipe %0d", p));
  endfunction

  function void line_event(bit [33:0] line, bit inv);
    bit matched = 0;
    dc_l2_line state = l2.line_of(line);
    l2.note(line, $sformatf("line event inv %0d", inv));
    if (inv) begin
      state.gone = 1;
      state.putm_event_due = 0;
    end
    if (inv) begin
      if (!lev_ready_q) dc_log::error($sformatf("line event with inv for %h after a cycle with dis_lev_ready low", line));
      if (probe_occupancy >= LK_PROBE_QUEUE)
        dc_log::error($sformatf("line event for %h while the probe queue is full", line));
      else probe_occupancy++;
    end
    foreach (lev_expect[i])
    if (lev_expect[i].line == line && lev_expect[i].inv == inv) begin
      lev_expect.delete(i);
      matched = 1;
      snoop_levs++;
      break;
    end
    if (!matched) begin
      if (!inv) dc_log::error($sformatf("line event without inv for %h and no SNPSHARED", line));
      else begin
        dc_l2_line entry = l2.line_of(line);
        evictions++;
        eviction_lines.push_back(line);
        // A snoop event and an eviction event of one line can come in either order.
        if (!snoop_near(line)) begin
          if (entry.l1 == 0)
            l2.line_error(line, $sformatf("eviction event for line %h, which the L1 does not hold", line));
          else if (entry.evicted)
            l2.line_error(line, $sformatf("second eviction event for line %h without a new DATA", line));
        end
        entry.evicted = 1;
        if (sb.locked(line)) dc_log::error($sformatf("line %h evicted while a drain holds its lock", line));
        for (int t = 0; t < 2; t++)
        if (vif.sb_dc_hold_valid[t] && vif.sb_dc_hold_line[t*34+:34] == line && dc_log::cycle > sb.hold_start[t])
          dc_log::error($sformatf("line %h evicted during the LR hold of thread %0d", line, t));
        for (int id = 0; id < 12; id++)
        if (l2.id_state[id] == 1 && l2.id_line[id] == line && l2.id_opcode[id] == LK_L2_UPGRADE)
          dc_log::error($sformatf("line %h evicted while its UPGRADE id %0d is pending", line, id));
      end
    end
    sb.line_event(line, inv);
  endfunction

  function bit snoop_near(bit [33:0] line);
    if (l2.snoop_open(line) || l2.snp_cur != null && l2.snp_cur.line == line) return 1;
    foreach (lev_expect[i]) if (lev_expect[i].line == line) return 1;
    for (int i = l2.snp_done.size() - 1; i >= 0 && i >= l2.snp_done.size() - 8; i--)
      if (l2.snp_done[i].line == line && dc_log::cycle - l2.snp_done[i].answered < 16) return 1;
    return 0;
  endfunction

  function void check_mshr_count();
    int total = 0;
    for (int t = 0; t < 2; t++) begin
      int count = vif.dc_mshr_count[t*4+:4];
      total += count;
      if (count > max_mshr_count[t]) max_mshr_count[t] = count;
      if (since_reset > 4 && !skip_count && count < prev_map[t]) begin
        string held = "";
        foreach (ld.mshr_live[id]) if (ld.mshr_live[id] && ld.mshr_thread[id] == t)
          held = {held, $sformatf(" %0d(line %h, L2 state %0d)", id, ld.mshr_line[id], l2.id_state[id])};
        dc_log::error($sformatf("dc_mshr_count of thread %0d is %0d with %0d MSHRs seen in use:%s", t, count,
                                prev_map[t], held));
      end
      if (vif.thread_active[1-t] && ld.active_same[1-t] > 3) begin
        if (quota_stable[t] && count > LK_MSHR_QUOTA_SHARED)
          dc_log::error($sformatf("thread %0d holds %0d MSHRs while its sibling is active", t, count));
        if (count <= LK_MSHR_QUOTA_SHARED) quota_stable[t] = 1;
      end else quota_stable[t] = 0;
      prev_map[t] = ld.mshrs_of(t);
    end
    if (total > LK_MSHRS) dc_log::error($sformatf("dc_mshr_count adds up to %0d", total));
  endfunction

  function void check_snoop_progress();
    if (vif.snp_valid && !vif.snp_ready) begin
      if (dc_log::cycle - snp_offer_since == snoop_bound)
        dc_log::error($sformatf("snoop of line %h not taken for %0d cycles", vif.snp_line, snoop_bound));
    end else snp_offer_since = dc_log::cycle;
    foreach (l2.snp_wait[i])
    if (dc_log::cycle - l2.snp_wait[i].taken == snoop_bound)
      dc_log::error($sformatf("snoop of line %h taken in cycle %0d not answered after %0d cycles", l2.snp_wait[i].line,
                              l2.snp_wait[i].taken, snoop_bound));
    foreach (lev_expect[i])
    if (lev_expect[i].answered != 0 && dc_log::cycle - lev_expect[i].answered == 64)
      dc_log::error($sformatf("no line event for the snoop of line %h answered in cycle %0d", lev_expect[i].line,
                              lev_expect[i].answered));
  endfunction

  // DRIVE AFTER THE FALLING EDGE
  function void drive();
    if (!vif.rst_n || since_reset == 0) begin
      vif.dis_lev_ready = 0;
      vif.thread_active = active_setting;
      l2.drive_quiet();
      sb.quiet = 1;
      ld.quiet = 1;
      sb.drive();
      ld.drive();
      return;
    end
    sb.quiet = 0;
    ld.quiet = 0;
    if (probe_occupancy > 0 && $urandom_range(0, 99) < probe_drain_pct) probe_occupancy--;
    vif.dis_lev_ready = probe_occupancy <= LK_PROBE_QUEUE - 2 && dc_log::cycle >= lev_stall_until &&
        $urandom_range(0, 99) >= lev_stall_pct;

    if (active_toggle_permille > 0 && $urandom_range(0, 999) < active_toggle_permille)
      active_setting[$urandom_range(0, 1)] ^= 1'b1;
    if (active_setting == 0) active_setting = 2'b01;
    vif.thread_active = active_setting;

    if (random_store_permille > 0 && pool.size() != 0 && sb.live() < 12 &&
        $urandom_range(0, 999) < random_store_permille) begin
      int thread = $urandom_range(0, 1);
      bit [33:0] line = pool[$urandom_range(0, pool.size() - 1)];
      int pick = $urandom_range(0, 99);
      if (!random_threads[thread]) thread = 1 - thread;
      if (pick < 6) void'(sb.add_rmw(thread, line, $urandom_range(0, 7), {$urandom(), $urandom()}));
      else if (pick < 9) begin
        int word = $urandom_range(0, 7);
        void'(sb.add_lr(thread, line, word, $urandom_range(4, 64)));
        if ($urandom_range(0, 1) != 0) void'(sb.add_sc(thread, line, word, {$urandom(), $urandom()}));
      end
      else void'(sb.add_random_store(thread, line));
    end

    l2.drive();
    sb.drive();
    ld.drive();
  endfunction

  function bit quiet();
    return ld.live == 0 && sb.live() == 0 && l2.idle();
  endfunction
endclass

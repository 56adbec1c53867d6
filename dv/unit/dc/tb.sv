module tb;
  parameter int L2_LATENCY = 20;
  parameter int RANDOM_CYCLES = 30000;
  parameter int RANDOM_RESETS = 2;

  `include "lk_defs.vh"

  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  dc_if bus (.clk(clk));
  dc_env env;

  logic rst_n = 1'b1;
  assign bus.rst_n = rst_n;
  initial #1 rst_n = 1'b0;

  lk_dc dut (
      .clk(clk),
      .rst_n(rst_n),
      .dc_ld_valid_s1(bus.dc_ld_valid_s1),
      .dc_ld_index_s1(bus.dc_ld_index_s1),
      .dc_ld_valid_s2(bus.dc_ld_valid_s2),
      .dc_ld_thread_s2(bus.dc_ld_thread_s2),
      .dc_ld_pa_s2(bus.dc_ld_pa_s2),
      .dc_ld_xlat_s2(bus.dc_ld_xlat_s2),
      .dc_ld_hit_s3(bus.dc_ld_hit_s3),
      .dc_ld_replay_s4(bus.dc_ld_replay_s4),
      .dc_ld_reason_s4(bus.dc_ld_reason_s4),
      .dc_ld_mshr_s4(bus.dc_ld_mshr_s4),
      .dc_ld_word_s4(bus.dc_ld_word_s4),
      .dc_ld_miss_s4(bus.dc_ld_miss_s4),
      .dc_ld_thread_s4(bus.dc_ld_thread_s4),
      .thread_active(bus.thread_active),
      .dc_mshr_count(bus.dc_mshr_count),
      .dc_mshr_free(bus.dc_mshr_free),
      .dc_fill_done_valid(bus.dc_fill_done_valid),
      .dc_fill_done_mshr(bus.dc_fill_done_mshr),
      .sb_dc_lock_valid(bus.sb_dc_lock_valid),
      .sb_dc_lock_entry(bus.sb_dc_lock_entry),
      .sb_dc_lock_thread(bus.sb_dc_lock_thread),
      .sb_dc_lock_sc(bus.sb_dc_lock_sc),
      .sb_dc_lock_line(bus.sb_dc_lock_line),
      .sb_dc_lock_rd_banks(bus.sb_dc_lock_rd_banks),
      .dc_sb_lock_ready(bus.dc_sb_lock_ready),
      .dc_sb_lock_rsp_valid(bus.dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry(bus.dc_sb_lock_rsp_entry),
      .dc_sb_lock_rsp_status(bus.dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data(bus.dc_sb_lock_rsp_data),
      .sb_dc_wr_valid(bus.sb_dc_wr_valid),
      .sb_dc_wr_entry(bus.sb_dc_wr_entry),
      .sb_dc_wr_thread(bus.sb_dc_wr_thread),
      .sb_dc_wr_line(bus.sb_dc_wr_line),
      .sb_dc_wr_banks(bus.sb_dc_wr_banks),
      .sb_dc_wr_mask(bus.sb_dc_wr_mask),
      .sb_dc_wr_data(bus.sb_dc_wr_data),
      .dc_sb_wr_ready(bus.dc_sb_wr_ready),
      .dc_sb_wr_done_valid(bus.dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry(bus.dc_sb_wr_done_entry),
      .sb_own_valid(bus.sb_own_valid),
      .sb_own_thread(bus.sb_own_thread),
      .sb_own_line(bus.sb_own_line),
      .dc_sb_own_ready(bus.dc_sb_own_ready),
      .dc_sb_own_done_valid(bus.dc_sb_own_done_valid),
      .dc_sb_own_done_line(bus.dc_sb_own_done_line),
      .dc_sb_bank_busy(bus.dc_sb_bank_busy),
      .sb_dc_hold_valid(bus.sb_dc_hold_valid),
      .sb_dc_hold_line(bus.sb_dc_hold_line),
      .dc_sb_hold_snoop(bus.dc_sb_hold_snoop),
      .dis_lev_ready(bus.dis_lev_ready),
      .dc_sb_lev_valid(bus.dc_sb_lev_valid),
      .dc_sb_lev_line(bus.dc_sb_lev_line),
      .dc_sb_lev_inv(bus.dc_sb_lev_inv),
      .dc_sbw_valid(bus.dc_sbw_valid),
      .dc_sbw_thread(bus.dc_sbw_thread),
      .dc_sbw_line(bus.dc_sbw_line),
      .l2_req_valid(bus.l2_req_valid),
      .l2_req_ready(bus.l2_req_ready),
      .l2_req_opcode(bus.l2_req_opcode),
      .l2_req_id(bus.l2_req_id),
      .l2_req_line(bus.l2_req_line),
      .l2_req_beat(bus.l2_req_beat),
      .l2_req_data(bus.l2_req_data),
      .l2_rsp_valid(bus.l2_rsp_valid),
      .l2_rsp_opcode(bus.l2_rsp_opcode),
      .l2_rsp_id(bus.l2_rsp_id),
      .l2_rsp_grant(bus.l2_rsp_grant),
      .l2_rsp_beat(bus.l2_rsp_beat),
      .l2_rsp_data(bus.l2_rsp_data),
      .snp_valid(bus.snp_valid),
      .snp_ready(bus.snp_ready),
      .snp_opcode(bus.snp_opcode),
      .snp_line(bus.snp_line),
      .snp_rsp_valid(bus.snp_rsp_valid),
      .snp_rsp_ready(bus.snp_rsp_ready),
      .snp_rsp_opcode(bus.snp_rsp_opcode),
      .snp_rsp_id(bus.snp_rsp_id),
      .snp_rsp_beat(bus.snp_rsp_beat),
      .snp_rsp_data(bus.snp_rsp_data)
  );

  // STEPPING
  always @(posedge clk) begin
    if (env != null) env.sample();
    dc_log::cycle++;
    if (dc_log::cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  always @(negedge clk) if (env != null) env.drive();

  // HELPERS
  function automatic bit [33:0] make_line(int set, int tag);
    return {26'h0a0000 + 26'(tag) * 26'h137, 8'(set)};
  endfunction

  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic quiesce(string phase, int limit = 6000);
    int waited = 0;
    while (!env.quiet()) begin
      tick();
      if (++waited > limit) begin
        dc_log::error($sformatf("%s: not quiet after %0d cycles (loads %0d, drain entries %0d, L2 idle %0d)", phase,
                                limit, env.ld.live, env.sb.live(), env.l2.idle()));
        break;
      end
    end
  endtask

  // Every line is taken back by the L2, which then must hold the latest data.
  task automatic flush_all(string phase);
    foreach (env.l2.lines[line]) env.l2.push_op(line, OP_FLUSH, dc_log::cycle);
    quiesce(phase);
  endtask

  task automatic apply_reset(int cycles);
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    env.reset();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic void expect_first(dc_load load, int outcome, string what);
    if (load.outcomes.size() == 0 || load.outcomes[0] != outcome)
      dc_log::error($sformatf("%s: load %0d PA %h first outcome %0d, expected %0d", what, load.serial,
                              {load.line, load.word[2:0], 3'b0}, load.outcomes.size() ? load.outcomes[0] : -1,
                              outcome));
  endfunction

  function automatic void store_word(int thread, bit [33:0] line, int word, bit [63:0] value);
    bit [511:0] data = '0;
    data[word*64+:64] = value;
    void'(env.sb.add_store(thread, line, 64'hff << (8 * word), data));
  endfunction

  `include "dc_phases.svh"

  initial begin
    env = new(bus);
    env.l2.latency = L2_LATENCY;
    for (int set = 0; set < 4; set++)
      for (int tag = 0; tag < 6; tag++) env.pool.push_back(make_line(set == 0 ? 8'h05 : set == 1 ? 8'h45 : set == 2 ?
                                                                     8'h13 : 8'haa, tag));
    env.l2.pool = env.pool;
    env.ld.pool = env.pool;

    $display("cycle %0d: reset first cycle", dc_log::cycle);
    phase_reset_first_cycle();
    $display("cycle %0d: bank", dc_log::cycle);
    phase_bank();
    $display("cycle %0d: merge", dc_log::cycle);
    phase_merge();
    $display("cycle %0d: bank pressure", dc_log::cycle);
    phase_bank_pressure();
    $display("cycle %0d: quota", dc_log::cycle);
    phase_quota();
    $display("cycle %0d: writeback rmw", dc_log::cycle);
    phase_writeback_rmw();
    $display("cycle %0d: pinned upgrade", dc_log::cycle);
    phase_pinned_upgrade();
    $display("cycle %0d: pinned mixed", dc_log::cycle);
    phase_pinned_mixed();
    $display("cycle %0d: drain leaving evict", dc_log::cycle);
    phase_drain_leaving_evict();
    $display("cycle %0d: drain leaving snoop", dc_log::cycle);
    phase_drain_leaving_snoop();
    $display("cycle %0d: snoop fill race", dc_log::cycle);
    phase_snoop_fill_race();
    $display("cycle %0d: lr spin snoop", dc_log::cycle);
    phase_lr_spin_snoop();
    $display("cycle %0d: hold switch", dc_log::cycle);
    phase_hold_switch();
    $display("cycle %0d: grantack channel", dc_log::cycle);
    phase_grantack_channel();
    $display("cycle %0d: snoop no wait", dc_log::cycle);
    phase_snoop_no_wait();
    $display("cycle %0d: ownership quota", dc_log::cycle);
    phase_own_quota();
    $display("cycle %0d: ownership race", dc_log::cycle);
    phase_own_race();
    $display("cycle %0d: replacement", dc_log::cycle);
    phase_replacement();
    $display("cycle %0d: random", dc_log::cycle);
    phase_random();

    flush_all("final");
    $display("loads %0d (hits %0d misses %0d bank replays %0d MSHR replays %0d conflicts %0d same-word pairs %0d)",
             env.ld.completed, env.ld.hits, env.ld.misses, env.ld.bank_replays, env.ld.mshr_replays, env.ld.conflicts,
             env.ld.same_word_pairs);
    $display("drains %0d (rmw %0d lr %0d leaving %0d notown %0d) grants %0d putm %0d snoops %0d ackdata %0d",
             env.sb.drains, env.sb.rmws, env.sb.lrs, env.sb.leaving_answers, env.sb.notown_answers, env.l2.grants,
             env.l2.putms, env.l2.snoops_answered, env.l2.ackdatas);
    $display("outside writes %0d evictions %0d snoop events %0d max MSHRs %0d/%0d", env.l2.outside_writes, env.evictions, env.snoop_levs,
             env.max_mshr_count[0], env.max_mshr_count[1]);
    $display("SCs inside their hold %0d, %0d of them with a snoop waiting", env.sb.scs, env.sb.scs_past_snoop);

    // Every kind of traffic the checks rely on must have happened.
    if (env.sb.leaving_answers == 0) dc_log::error("no lock was answered LEAVING");
    if (env.l2.putms == 0 || env.l2.ackdatas == 0) dc_log::error("no PUTM or no ACKDATA");
    if (env.ld.bank_replays == 0 || env.ld.mshr_replays == 0) dc_log::error("no BANK or no MSHR replay");
    if (env.l2.outside_writes == 0 || env.evictions == 0) dc_log::error("no outside write or no eviction");
    if (env.sb.rmws == 0 || env.sb.lrs == 0 || env.sb.scs == 0)
      dc_log::error("no read-modify-write, no LR or no SC inside a hold");
    if (dc_log::errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", dc_log::errors);
    $finish;
  end
endmodule

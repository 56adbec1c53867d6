module tb;
  import dis_model_pkg::*;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter RANDOM_CYCLES = 12000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HIW = 2 * FIW;
  localparam LINES = 12;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] agu_flt_valid_s3;
  logic [1:0] agu_flt_thread_s3;
  logic [2*IW-1:0] agu_flt_lq_s3;
  logic [1:0] agu_flt_epoch_s3;
  logic [1:0] agu_flt_half_s3;
  logic [67:0] agu_flt_line_s3;
  logic [N-1:0] lq_epoch;
  logic [2*N-1:0] lq_flt_ins;
  wire [1:0] s3_flt_valid;
  wire [2*IW-1:0] s3_flt_lq;
  wire [1:0] s3_flt_epoch;
  wire [1:0] s3_flt_half;
  wire [2*HIW-1:0] s3_flt_idx;
  wire [1:0] dis_probe_replay_s3;
  wire [2*SLOT_W-1:0] dis_probe_slot_s3;
  logic [4:0] rm_thread;
  logic [9:0] rm_flt_valid;
  logic [10*HIW-1:0] rm_flt_idx;
  wire flt_walk_ready;
  logic agu_sta_valid_s3;
  logic agu_sta_thread_s3;
  logic [7:0] agu_sta_rob_s3;
  logic [JW-1:0] agu_sta_sq_s3;
  logic agu_sta_half_s3;
  logic [36:0] agu_sta_word_s3;
  logic [7:0] agu_sta_mask_s3;
  wire scam_valid;
  wire scam_thread;
  wire [7:0] scam_rob;
  wire [73:0] scam_word;
  wire [15:0] scam_mask;
  logic scam_hit;
  logic [7:0] scam_ld_rob;
  logic [47:0] scam_ld_pc;
  logic dc_sb_lev_valid;
  logic [33:0] dc_sb_lev_line;
  logic dc_sb_lev_inv;
  wire dis_lev_ready;
  logic dc_sbw_valid;
  logic dc_sbw_thread;
  logic [33:0] dc_sbw_line;
  logic sb_dc_wr_valid;
  logic dc_sb_wr_ready;
  logic [7:0] sb_dc_wr_banks;
  logic sb_lev_valid;
  logic sb_lev_thread;
  logic [33:0] sb_lev_line;
  wire dis_sb_ready;
  wire [LK_PROBE_QUEUE-1:0] lsnap_valid;
  wire [LK_PROBE_QUEUE-1:0] lsnap_thread;
  wire lcam_valid;
  wire [LK_PROBE_QUEUE-1:0] lcam_hot;
  wire [33:0] lcam_line;
  logic lcam_hit;
  logic [7:0] lcam_ld_rob;
  logic [47:0] lcam_ld_pc;
  wire [2*LK_PROBE_QUEUE-1:0] dis_probe_busy;
  wire [LK_PROBE_QUEUE-1:0] dis_probe_done;
  logic [1:0] kill_valid;
  logic [15:0] kill_rob;
  wire dis_viol_valid;
  wire dis_viol_thread;
  wire [7:0] dis_viol_rob;
  wire [47:0] dis_viol_pc;
  wire dis_viol_store;
  wire [JW-1:0] dis_viol_sq;
  logic [1:0] reg_full_search;
  wire [1:0] dis_flt_mode;
  wire [63:0] dis_event_inc;

  lk_dis #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .agu_flt_valid_s3   (agu_flt_valid_s3),
      .agu_flt_thread_s3  (agu_flt_thread_s3),
      .agu_flt_lq_s3      (agu_flt_lq_s3),
      .agu_flt_epoch_s3   (agu_flt_epoch_s3),
      .agu_flt_half_s3    (agu_flt_half_s3),
      .agu_flt_line_s3    (agu_flt_line_s3),
      .lq_epoch           (lq_epoch),
      .lq_flt_ins         (lq_flt_ins),
      .s3_flt_valid       (s3_flt_valid),
      .s3_flt_lq          (s3_flt_lq),
      .s3_flt_epoch       (s3_flt_epoch),
      .s3_flt_half        (s3_flt_half),
      .s3_flt_idx         (s3_flt_idx),
      .dis_probe_replay_s3(dis_probe_replay_s3),
      .dis_probe_slot_s3  (dis_probe_slot_s3),
      .rm_thread          (rm_thread),
      .rm_flt_valid       (rm_flt_valid),
      .rm_flt_idx         (rm_flt_idx),
      .flt_walk_ready     (flt_walk_ready),
      .agu_sta_valid_s3   (agu_sta_valid_s3),
      .agu_sta_thread_s3  (agu_sta_thread_s3),
      .agu_sta_rob_s3     (agu_sta_rob_s3),
      .agu_sta_sq_s3      (agu_sta_sq_s3),
      .agu_sta_half_s3    (agu_sta_half_s3),
      .agu_sta_word_s3    (agu_sta_word_s3),
      .agu_sta_mask_s3    (agu_sta_mask_s3),
      .scam_valid         (scam_valid),
      .scam_thread        (scam_thread),
      .scam_rob           (scam_rob),
      .scam_word          (scam_word),
      .scam_mask          (scam_mask),
      .scam_hit           (scam_hit),
      .scam_ld_rob        (scam_ld_rob),
      .scam_ld_pc         (scam_ld_pc),
      .dc_sb_lev_valid    (dc_sb_lev_valid),
      .dc_sb_lev_line     (dc_sb_lev_line),
      .dc_sb_lev_inv      (dc_sb_lev_inv),
      .dis_lev_ready      (dis_lev_ready),
      .dc_sbw_valid       (dc_sbw_valid),
      .dc_sbw_thread      (dc_sbw_thread),
      .dc_sbw_line        (dc_sbw_line),
      .sb_dc_wr_valid     (sb_dc_wr_valid),
      .dc_sb_wr_ready     (dc_sb_wr_ready),
      .sb_dc_wr_banks     (sb_dc_wr_banks),
      .sb_lev_valid       (sb_lev_valid),
      .sb_lev_thread      (sb_lev_thread),
      .sb_lev_line        (sb_lev_line),
      .dis_sb_ready       (dis_sb_ready),
      .lsnap_valid        (lsnap_valid),
      .lsnap_thread       (lsnap_thread),
      .lcam_valid         (lcam_valid),
      .lcam_hot           (lcam_hot),
      .lcam_line          (lcam_line),
      .lcam_hit           (lcam_hit),
      .lcam_ld_rob        (lcam_ld_rob),
      .lcam_ld_pc         (lcam_ld_pc),
      .dis_probe_busy     (dis_probe_busy),
      .dis_probe_done     (dis_probe_done),
      .kill_valid         (kill_valid),
      .kill_rob           (kill_rob),
      .dis_viol_valid     (dis_viol_valid),
      .dis_viol_thread    (dis_viol_thread),
      .dis_viol_rob       (dis_viol_rob),
      .dis_viol_pc        (dis_viol_pc),
      .dis_viol_store     (dis_viol_store),
      .dis_viol_sq        (dis_viol_sq),
      .reg_full_search    (reg_full_search),
      .dis_flt_mode       (dis_flt_mode),
      .dis_event_inc      (dis_event_inc)
  );

  // WATCHDOG
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  int errors = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endfunction

  // COUNTERS INSIDE THE DUT
  function automatic int dut_count(input int t, input int i);
    int value = 0;
    for (int plane = 0; plane < LK_FLT_CNT_W; plane++) begin
      if (t == 0) value |= int'(dut.g_filter[0].u_filter.count_q[plane][i]) << plane;
      else value |= int'(dut.g_filter[1].u_filter.count_q[plane][i]) << plane;
    end
    return value;
  endfunction

  // LQ ENVIRONMENT
  // Entries hold a thread, a ROB id and one line per half. The filter's
  // inserts are recorded as the LQ records them, and removals return them.
  bit e_live[N];
  bit e_removing[N];
  bit e_thread[N];
  bit e_epoch[N];
  bit e_split[N];
  bit [7:0] e_rob[N];
  bit [33:0] e_line[N][2];
  bit e_ins[N][2];
  int e_ins_cycle[N][2];
  int e_a[N][2];
  int e_b[N][2];
  bit [7:0] next_rob[2];
  bit [33:0] pool[LINES];
  bit e_taken[N];  // removed or inserted in the current cycle

  // STIMULUS KNOBS (percent)
  int p_alloc = 40;
  int p_ins = 60;
  int p_commit = 30;
  int p_kill = 2;
  int p_sta = 30;
  int p_inv = 15;
  int p_shared = 5;
  int p_write = 30;
  int p_bank = 50;
  int p_scam_hit = 30;
  int p_lcam_hit = 30;
  int p_full = 0;
  bit random_on = 1;

  // LQ answers, set at the end of the cycle of the search
  bit scam_asked, lcam_asked;
  bit [7:0] scam_asked_rob;
  int lcam_asked_slot;
  bit slot_thread[LK_PROBE_QUEUE];
  bit force_scam, force_lcam;
  bit forced_scam_hit, forced_lcam_hit;
  bit [7:0] forced_scam_rob, forced_lcam_rob;

  // L1 and store buffer writes
  bit inv_next;
  bit [33:0] inv_line_next;
  bit want_inv;
  bit [33:0] want_inv_line;
  typedef struct {
    bit thread;
    bit [33:0] line;
    bit [7:0] banks;
    bit started;
    int left;
  } dc_write_t;
  dc_write_t dcq[$];
  bit sbw_next;
  bit sbw_next_thread;
  bit [33:0] sbw_next_line;
  bit req_valid;
  bit req_thread;
  bit [33:0] req_line;
  bit [7:0] req_banks;

  // Store buffer completion reports, one per write event and in event order.
  // The delay is random, so that a report can come before or after the
  // event's search ends.
  localparam REPORT_DELAY_MAX = 12;
  typedef struct {
    int due;
    bit thread;
    bit [33:0] line;
  } sb_report_t;
  sb_report_t reports[$];
  int last_report_due;
  bit sblev_next;
  bit sblev_next_thread;
  bit [33:0] sblev_next_line;

  // COVERAGE OF THE CASES THE PLAN NAMES
  int cov_lev_blocked = 0;
  int cov_sb_blocked = 0;
  int cov_queue_full = 0;
  int cov_three_arrivals = 0;
  int cov_slot_used[LK_PROBE_QUEUE] = '{default: 0};
  int cov_needless = 0;
  int cov_held = 0;
  int cov_mode_entered = 0;
  int cov_mode_left = 0;
  int cov_viol_store = 0;
  int cov_viol_line = 0;
  int cov_replay = 0;
  int cov_killed_result = 0;
  int cov_inv_and_sbw = 0;

  dis_ref model;

  function automatic int pick(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [7:0] rand_rob_near(input bit t, input int back);
    return next_rob[t] - 8'd1 - 8'($urandom % back);
  endfunction

  // INPUT DEFAULTS
  task automatic clear_inputs();
    agu_flt_valid_s3 = '0;
    agu_flt_thread_s3 = '0;
    agu_flt_lq_s3 = '0;
    agu_flt_epoch_s3 = '0;
    agu_flt_half_s3 = '0;
    agu_flt_line_s3 = '0;
    rm_thread = '0;
    rm_flt_valid = '0;
    rm_flt_idx = '0;
    agu_sta_valid_s3 = 1'b0;
    agu_sta_thread_s3 = 1'b0;
    agu_sta_rob_s3 = '0;
    agu_sta_sq_s3 = '0;
    agu_sta_half_s3 = 1'b0;
    agu_sta_word_s3 = '0;
    agu_sta_mask_s3 = '0;
    dc_sb_lev_valid = 1'b0;
    dc_sb_lev_line = '0;
    dc_sb_lev_inv = 1'b0;
    dc_sbw_valid = 1'b0;
    dc_sbw_thread = 1'b0;
    dc_sbw_line = '0;
    sb_lev_valid = 1'b0;
    sb_lev_thread = 1'b0;
    sb_lev_line = '0;
    kill_valid = '0;
    kill_rob = '0;
    for (int e = 0; e < N; e++) e_taken[e] = 0;
  endtask

  // ENVIRONMENT OUTPUTS OF THE CYCLE
  // The LQ vectors, the LQ answers and the L1 events follow from the
  // environment's state and the DUT's outputs of earlier cycles.
  task automatic drive_lq();
    for (int e = 0; e < N; e++) begin
      lq_epoch[e] = e_epoch[e];
      lq_flt_ins[e] = e_ins[e][0];
      lq_flt_ins[N+e] = e_ins[e][1];
    end
  endtask

  task automatic drive_env();
    drive_lq();
    scam_hit = 1'b0;
    scam_ld_rob = $urandom;
    scam_ld_pc = {$urandom, $urandom};
    if (scam_asked) begin
      scam_hit = force_scam ? forced_scam_hit : pick(p_scam_hit);
      scam_ld_rob = force_scam ? forced_scam_rob : scam_asked_rob + 8'd1 + 8'($urandom % 20);
    end
    lcam_hit = 1'b0;
    lcam_ld_rob = $urandom;
    lcam_ld_pc = {$urandom, $urandom};
    if (lcam_asked) begin
      lcam_hit = force_lcam ? forced_lcam_hit : pick(p_lcam_hit);
      lcam_ld_rob = force_lcam ? forced_lcam_rob : rand_rob_near(slot_thread[lcam_asked_slot], 40);
    end
    if (inv_next) begin
      dc_sb_lev_valid = 1'b1;
      dc_sb_lev_inv = 1'b1;
      dc_sb_lev_line = inv_line_next;
    end else if (random_on && pick(p_shared)) begin
      dc_sb_lev_valid = 1'b1;
      dc_sb_lev_line = pool[$urandom%LINES];
    end
    dc_sbw_valid = sbw_next;
    dc_sbw_thread = sbw_next_thread;
    dc_sbw_line = sbw_next_line;
    sb_lev_valid = sblev_next;
    sb_lev_thread = sblev_next_thread;
    sb_lev_line = sblev_next_line;
    sb_dc_wr_valid = req_valid;
    sb_dc_wr_banks = req_banks;
    dc_sb_wr_ready = pick(70);
  endtask

  // LQ STIMULUS HELPERS
  task automatic remove_lane(input int lane, input int e);
    rm_thread[lane] = e_thread[e];
    for (int h = 0; h < 2; h++) begin
      rm_flt_valid[lane*2+h] = e_ins[e][h];
      rm_flt_idx[(lane*2+h)*HIW+:HIW] = {FIW'(e_b[e][h]), FIW'(e_a[e][h])};
    end
    e_taken[e] = 1;
  endtask

  task automatic insert_pipe(input int p, input int e, input int h, input bit good_epoch);
    agu_flt_valid_s3[p] = 1'b1;
    agu_flt_thread_s3[p] = e_thread[e];
    agu_flt_lq_s3[p*IW+:IW] = e;
    agu_flt_epoch_s3[p] = good_epoch ? e_epoch[e] : !e_epoch[e];
    agu_flt_half_s3[p] = h;
    agu_flt_line_s3[p*34+:34] = e_line[e][h];
    e_taken[e] = 1;
    drive_lq();
  endtask

  task automatic store_probe(input bit t, input bit [7:0] rob, input bit [33:0] line, input bit half);
    agu_sta_valid_s3 = 1'b1;
    agu_sta_thread_s3 = t;
    agu_sta_rob_s3 = rob;
    agu_sta_sq_s3 = JW'($urandom % SQ_ENTRIES);
    agu_sta_half_s3 = half;
    agu_sta_word_s3 = {line, 3'($urandom)};
    agu_sta_mask_s3 = 8'($urandom) | 8'h01;
  endtask

  function automatic int allocate(input bit t, input bit [33:0] line0, input bit [33:0] line1,
                                  input bit split);
    int start = $urandom % N;
    for (int k = 0; k < N; k++) begin
      int e = (start + k) % N;
      if (!e_live[e] && !e_removing[e] && !e_taken[e]) begin
        e_live[e] = 1;
        e_thread[e] = t;
        e_epoch[e] = !e_epoch[e];
        e_split[e] = split;
        e_rob[e] = next_rob[t];
        next_rob[t] = next_rob[t] + 8'd1;
        e_line[e][0] = line0;
        e_line[e][1] = line1;
        e_ins[e][0] = 0;
        e_ins[e][1] = 0;
        return e;
      end
    end
    return -1;
  endfunction

  function automatic bit window_room(input bit t);
    for (int e = 0; e < N; e++)
    if ((e_live[e] || e_removing[e]) && e_thread[e] == t && 8'(next_rob[t] - e_rob[e]) > 8'd90)
      return 0;
    return 1;
  endfunction

  // RANDOM STIMULUS
  task automatic drive_random();
    int lane;
    // commits, then the walk
    lane = 0;
    for (int k = 0; k < 3; k++) begin
      if (pick(p_commit)) begin
        int start = $urandom % N;
        for (int j = 0; j < N; j++) begin
          int e = (start + j) % N;
          if (e_live[e] && !e_taken[e]) begin
            remove_lane(lane, e);
            e_live[e] = 0;
            lane++;
            break;
          end
        end
      end
    end
    if (flt_walk_ready) begin
      lane = 3;
      for (int e = 0; e < N && lane < 5; e++) begin
        if (e_removing[e]) begin
          remove_lane(lane, e);
          lane++;
        end
      end
    end

    // stage 3 inserts, some for halves already inserted or with an old epoch
    for (int p = 0; p < 2; p++) begin
      if (pick(p_ins)) begin
        int start = $urandom % N;
        for (int j = 0; j < N; j++) begin
          int e = (start + j) % N;
          if (e_live[e] && !e_taken[e]) begin
            int h = e_split[e] ? int'($urandom % 2) : 0;
            insert_pipe(p, e, h, pick(95));
            break;
          end
        end
      end
    end

    // store probes
    if (pick(p_sta)) begin
      bit t = $urandom % 2;
      store_probe(t, rand_rob_near(t, 30), pool[$urandom%LINES], $urandom % 2);
    end

    // kills
    for (int t = 0; t < 2; t++) begin
      if (pick(p_kill)) begin
        kill_valid[t] = 1'b1;
        kill_rob[t*8+:8] = rand_rob_near(t, 20);
      end
    end

    reg_full_search = {pick(p_full), pick(p_full)};
  endtask

  // CHECK AGAINST THE MODEL
  task automatic check_cycle();
    dis_in_t in;
    dis_out_t out;

    // no false negative: every resident half's counters are non-zero, or the
    // half is the insert of the last cycle that the filter counts in this one
    for (int e = 0; e < N; e++) begin
      for (int h = 0; h < 2; h++) begin
        if (e_ins[e][h] && !model.mode[e_thread[e]] && e_ins_cycle[e][h] != cycle - 1) begin
          if (dut_count(e_thread[e], e_a[e][h]) == 0 || dut_count(e_thread[e], e_b[e][h]) == 0)
            fail($sformatf("false negative: entry %0d half %0d of thread %0d has a zero counter",
                           e, h, e_thread[e]));
        end
      end
    end
    if (cycle % 32 == 0) begin
      for (int t = 0; t < 2; t++) begin
        if (!model.mode[t]) begin
          for (int i = 0; i < FLT_COUNTERS; i++) begin
            if (dut_count(t, i) != model.count(t, i))
              fail($sformatf("thread %0d counter %0d is %0d, model %0d", t, i, dut_count(t, i),
                             model.count(t, i)));
          end
        end
      end
    end

    for (int p = 0; p < 2; p++) begin
      int e = agu_flt_lq_s3[p*IW+:IW];
      in.flt_valid[p] = agu_flt_valid_s3[p];
      in.flt_thread[p] = agu_flt_thread_s3[p];
      in.flt_lq[p] = e;
      in.flt_epoch[p] = agu_flt_epoch_s3[p];
      in.flt_half[p] = agu_flt_half_s3[p];
      in.flt_line[p] = agu_flt_line_s3[p*34+:34];
      in.entry_epoch[p] = lq_epoch[e];
      in.entry_inserted[p] = agu_flt_half_s3[p] ? lq_flt_ins[N+e] : lq_flt_ins[e];
    end
    for (int l = 0; l < 5; l++) in.rm_thread[l] = rm_thread[l];
    for (int h = 0; h < 10; h++) begin
      in.rm_valid[h] = rm_flt_valid[h];
      in.rm_idx_a[h] = rm_flt_idx[h*HIW+:FIW];
      in.rm_idx_b[h] = rm_flt_idx[h*HIW+FIW+:FIW];
    end
    in.sta_valid = agu_sta_valid_s3;
    in.sta_thread = agu_sta_thread_s3;
    in.sta_rob = agu_sta_rob_s3;
    in.sta_sq = agu_sta_sq_s3;
    in.sta_half = agu_sta_half_s3;
    in.sta_word = agu_sta_word_s3;
    in.sta_mask = agu_sta_mask_s3;
    in.scam_hit = scam_hit;
    in.scam_ld_rob = scam_ld_rob;
    in.scam_ld_pc = scam_ld_pc;
    in.lev_valid = dc_sb_lev_valid;
    in.lev_line = dc_sb_lev_line;
    in.lev_inv = dc_sb_lev_inv;
    in.sbw_valid = dc_sbw_valid;
    in.sbw_thread = dc_sbw_thread;
    in.sbw_line = dc_sbw_line;
    in.wr_valid = sb_dc_wr_valid;
    in.wr_ready = dc_sb_wr_ready;
    in.wr_banks = sb_dc_wr_banks;
    in.sb_lev_valid = sb_lev_valid;
    in.sb_lev_thread = sb_lev_thread;
    in.sb_lev_line = sb_lev_line;
    in.lcam_hit = lcam_hit;
    in.lcam_ld_rob = lcam_ld_rob;
    in.lcam_ld_pc = lcam_ld_pc;
    for (int t = 0; t < 2; t++) begin
      in.kill_valid[t] = kill_valid[t];
      in.kill_rob[t] = kill_rob[t*8+:8];
      in.full_search[t] = reg_full_search[t];
    end

    model.step(in, out);
    while (model.errors.size() > 0) fail({"model: ", model.errors.pop_front()});

    for (int p = 0; p < 2; p++) begin
      if (s3_flt_valid[p] !== out.s3_flt_valid[p])
        fail($sformatf("pipe %0d insert %b, model %b", p, s3_flt_valid[p], out.s3_flt_valid[p]));
      if (out.s3_flt_valid[p] &&
          (s3_flt_idx[p*HIW+:FIW] !== FIW'(out.s3_flt_idx_a[p]) ||
           s3_flt_idx[p*HIW+FIW+:FIW] !== FIW'(out.s3_flt_idx_b[p]) ||
           s3_flt_lq[p*IW+:IW] !== agu_flt_lq_s3[p*IW+:IW] ||
           s3_flt_epoch[p] !== agu_flt_epoch_s3[p] || s3_flt_half[p] !== agu_flt_half_s3[p]))
        fail($sformatf("pipe %0d insert fields differ from the model", p));
      if (dis_probe_replay_s3[p] !== out.replay[p])
        fail($sformatf("pipe %0d probe replay %b, model %b", p, dis_probe_replay_s3[p],
                       out.replay[p]));
      else if (out.replay[p] && dis_probe_slot_s3[p*SLOT_W+:SLOT_W] !== SLOT_W'(out.replay_slot[p]))
        fail($sformatf("pipe %0d replay slot %0d, model %0d", p, dis_probe_slot_s3[p*SLOT_W+:SLOT_W],
                       out.replay_slot[p]));
    end
    if (flt_walk_ready !== out.walk_ready) fail("flt_walk_ready differs from the model");
    if (scam_valid !== out.scam_valid)
      fail($sformatf("scam_valid %b, model %b", scam_valid, out.scam_valid));
    else if (out.scam_valid &&
             (scam_thread !== out.scam_thread || scam_rob !== out.scam_rob ||
              scam_word !== out.scam_word || scam_mask !== out.scam_mask))
      fail("store CAM fields differ from the model");
    for (int s = 0; s < LK_PROBE_QUEUE; s++) begin
      if (lsnap_valid[s] !== out.lsnap_valid[s] ||
          (out.lsnap_valid[s] && lsnap_thread[s] !== out.lsnap_thread[s]))
        fail($sformatf("slot %0d snapshot %b/%b, model %b/%b", s, lsnap_valid[s], lsnap_thread[s],
                       out.lsnap_valid[s], out.lsnap_thread[s]));
      if (dis_probe_done[s] !== out.done[s])
        fail($sformatf("slot %0d done %b, model %b", s, dis_probe_done[s], out.done[s]));
    end
    if (lcam_valid !== out.lcam_valid)
      fail($sformatf("lcam_valid %b, model %b", lcam_valid, out.lcam_valid));
    else if (out.lcam_valid && (lcam_hot !== LK_PROBE_QUEUE'(1) << out.lcam_slot ||
                                lcam_line !== out.lcam_line))
      fail($sformatf("line search slots %b line %h, model slot %0d line %h", lcam_hot, lcam_line,
                     out.lcam_slot, out.lcam_line));
    if (dis_lev_ready !== out.lev_ready)
      fail($sformatf("dis_lev_ready %b, model %b", dis_lev_ready, out.lev_ready));
    if (dis_sb_ready !== out.sb_ready)
      fail($sformatf("dis_sb_ready %b, model %b", dis_sb_ready, out.sb_ready));
    for (int t = 0; t < 2; t++) begin
      if (|dis_probe_busy[t*LK_PROBE_QUEUE+:LK_PROBE_QUEUE] !== out.pending[t])
        fail($sformatf("thread %0d busy slots %b, model pending %b", t,
                       dis_probe_busy[t*LK_PROBE_QUEUE+:LK_PROBE_QUEUE], out.pending[t]));
      for (int s = 0; s < LK_PROBE_QUEUE; s++)
      if (dis_probe_busy[t*LK_PROBE_QUEUE+s] !== out.busy[t][s])
        fail($sformatf("thread %0d slot %0d busy %b, model %b", t, s,
                       dis_probe_busy[t*LK_PROBE_QUEUE+s], out.busy[t][s]));
      if (dis_flt_mode[t] !== out.mode[t])
        fail($sformatf("thread %0d full-search mode %b, model %b", t, dis_flt_mode[t],
                       out.mode[t]));
      if (dis_event_inc[(16*t+LK_CNT_FLT_PROBES)*2+:2] !== 2'(out.probes[t]) ||
          dis_event_inc[(16*t+LK_CNT_LQ_SEARCHES)*2+:2] !== 2'(out.searches[t]) ||
          dis_event_inc[(16*t+LK_CNT_NEEDLESS)*2+:2] !== 2'(out.needless[t]) ||
          dis_event_inc[(16*t+LK_CNT_VIOLATIONS)*2+:2] !== 2'(out.violations[t]))
        fail($sformatf("thread %0d counter events %h, model probes %0d searches %0d needless %0d violations %0d",
                       t, dis_event_inc[32*t+:32], out.probes[t], out.searches[t],
                       out.needless[t], out.violations[t]));
    end
    for (int k = 0; k < 16; k++) begin
      if (k != LK_CNT_FLT_PROBES && k != LK_CNT_LQ_SEARCHES && k != LK_CNT_NEEDLESS &&
          k != LK_CNT_VIOLATIONS && (dis_event_inc[k*2+:2] !== 2'b00 ||
                                     dis_event_inc[(16+k)*2+:2] !== 2'b00))
        fail($sformatf("counter %0d has events", k));
    end
    if (dis_viol_valid !== out.viol_valid)
      fail($sformatf("dis_viol_valid %b, model %b", dis_viol_valid, out.viol_valid));
    else if (out.viol_valid &&
             (dis_viol_thread !== out.viol_thread || dis_viol_rob !== out.viol_rob ||
              dis_viol_pc !== out.viol_pc || dis_viol_store !== out.viol_store ||
              dis_viol_sq !== JW'(out.viol_sq)))
      fail($sformatf("violation t%0d rob %0d store %b, model t%0d rob %0d store %b",
                     dis_viol_thread, dis_viol_rob, dis_viol_store, out.viol_thread,
                     out.viol_rob, out.viol_store));

    // coverage
    if (!dis_lev_ready && rst_n && random_on) cov_lev_blocked++;
    if (!dis_sb_ready && rst_n && random_on) cov_sb_blocked++;
    if (&dut.u_queue.valid_q) cov_queue_full++;
    if ((lsnap_valid[0] + lsnap_valid[1] + lsnap_valid[2] + lsnap_valid[3]) == 3)
      cov_three_arrivals++;
    if (dc_sb_lev_valid && dc_sb_lev_inv && dc_sbw_valid) cov_inv_and_sbw++;
    for (int s = 0; s < LK_PROBE_QUEUE; s++) if (lsnap_valid[s]) cov_slot_used[s]++;
    if (|dut.u_viol.hold_valid_q) cov_held++;
    if (dis_viol_valid && dis_viol_store) cov_viol_store++;
    if (dis_viol_valid && !dis_viol_store) cov_viol_line++;
    if (|dis_probe_replay_s3) cov_replay++;
    if (dis_event_inc[LK_CNT_NEEDLESS*2+:2] != 0) cov_needless++;
  endtask

  // ENVIRONMENT UPDATE AT THE END OF THE CYCLE
  task automatic update_env(input bit allow_alloc);
    bit accepted;
    int outstanding;

    // the LQ records the filter's inserts
    for (int p = 0; p < 2; p++) begin
      if (s3_flt_valid[p]) begin
        int e = s3_flt_lq[p*IW+:IW];
        int h = s3_flt_half[p];
        if ((e_live[e] || e_removing[e]) && s3_flt_epoch[p] == e_epoch[e]) begin
          if (e_ins[e][h]) fail($sformatf("entry %0d half %0d inserted twice", e, h));
          e_ins[e][h] = 1;
          e_ins_cycle[e][h] = cycle;
          e_a[e][h] = s3_flt_idx[p*HIW+:FIW];
          e_b[e][h] = s3_flt_idx[p*HIW+FIW+:FIW];
        end
      end
    end

    // removals presented in this cycle free their entries
    for (int e = 0; e < N; e++) begin
      if (e_taken[e] && !e_live[e]) begin
        e_removing[e] = 0;
        e_ins[e][0] = 0;
        e_ins[e][1] = 0;
      end
    end

    // kills
    for (int t = 0; t < 2; t++) begin
      if (kill_valid[t]) begin
        for (int e = 0; e < N; e++) begin
          if (e_live[e] && e_thread[e] == t && at_or_after(e_rob[e], kill_rob[t*8+:8])) begin
            e_live[e] = 0;
            e_removing[e] = 1;
          end
        end
      end
    end

    // allocation
    if (allow_alloc && pick(p_alloc)) begin
      bit t = $urandom % 2;
      if (window_room(t)) begin
        bit split = pick(20);
        bit [33:0] line0 = pool[$urandom%LINES];
        void'(allocate(t, line0, pick(50) ? line0 + 34'd1 : line0, split));
      end
    end

    // LQ answers for the next cycle
    scam_asked = scam_valid;
    scam_asked_rob = scam_rob;
    lcam_asked = lcam_valid;
    for (int s = 0; s < LK_PROBE_QUEUE; s++) if (lcam_hot[s]) lcam_asked_slot = s;
    for (int s = 0; s < LK_PROBE_QUEUE; s++) if (lsnap_valid[s]) slot_thread[s] = lsnap_thread[s];

    // invalidations are decided only while the queue is ready
    inv_next = 0;
    if (dis_lev_ready && want_inv) begin
      inv_next = 1;
      inv_line_next = want_inv_line;
      want_inv = 0;
    end else if (dis_lev_ready && random_on && pick(p_inv)) begin
      inv_next = 1;
      inv_line_next = pool[$urandom%LINES];
    end

    // the L1's write queue
    sbw_next = 0;
    if (dcq.size() > 0) begin
      if (!dcq[0].started && dcq[0].banks != 0 && pick(p_bank)) begin
        dcq[0].started = 1;
        sbw_next = 1;
        sbw_next_thread = dcq[0].thread;
        sbw_next_line = dcq[0].line;
        begin
          sb_report_t r;
          r.due = cycle + 1 + 1 + int'($urandom % REPORT_DELAY_MAX);
          if (r.due <= last_report_due) r.due = last_report_due + 1;
          r.thread = dcq[0].thread;
          r.line = dcq[0].line;
          last_report_due = r.due;
          reports.push_back(r);
        end
      end else if (dcq[0].started || dcq[0].banks == 0) begin
        dcq[0].left--;
        if (dcq[0].left <= 0) void'(dcq.pop_front());
      end
    end

    // the store buffer's completion reports
    sblev_next = 0;
    if (reports.size() > 0 && reports[0].due <= cycle + 1) begin
      sblev_next = 1;
      sblev_next_thread = reports[0].thread;
      sblev_next_line = reports[0].line;
      void'(reports.pop_front());
    end

    // the store buffer's request register
    outstanding = int'(req_valid) + dcq.size();
    accepted = req_valid && dc_sb_wr_ready;
    if (accepted) begin
      dc_write_t w;
      w.thread = req_thread;
      w.line = req_line;
      w.banks = req_banks;
      w.started = 0;
      w.left = 1 + $urandom % 4;
      dcq.push_back(w);
      req_valid = 0;
    end
    if (dis_sb_ready && outstanding < 2 && !req_valid && random_on && pick(p_write)) begin
      req_valid = 1;
      req_thread = $urandom % 2;
      req_line = pool[$urandom%LINES];
      req_banks = pick(10) ? 8'h00 : 8'($urandom) | 8'h01;
    end
  endtask

  // CYCLE
  // Inputs are driven just after the clock edge, and the outputs are checked
  // and the environment moved on just before the next one. The task returns
  // once the outputs of the new cycle have settled.
  task automatic finish_cycle(input bit allow_alloc);
    #7;
    check_cycle();
    update_env(allow_alloc);
    @(posedge clk);
    #1;
    clear_inputs();
    drive_env();
    #1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    for (int e = 0; e < N; e++) begin
      e_live[e] = 0;
      e_removing[e] = 0;
      e_ins[e][0] = 0;
      e_ins[e][1] = 0;
    end
    dcq.delete();
    req_valid = 0;
    sbw_next = 0;
    reports.delete();
    last_report_due = 0;
    sblev_next = 0;
    inv_next = 0;
    want_inv = 0;
    scam_asked = 0;
    lcam_asked = 0;
    force_scam = 0;
    force_lcam = 0;
    reg_full_search = '0;
    clear_inputs();
    drive_env();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.reset();
    clear_inputs();
    drive_env();
  endtask

  // DIRECTED: SATURATION AND DRAIN
  task automatic saturation_case();
    int ents[$];
    bit [33:0] line = pool[0];
    bit [33:0] other = pool[1];
    int index_a;
    int index_b;
    int walk;
    for (int i = 0; i < LINES; i++) begin
      if (h3(0, pool[i], FIW) != h3(1, pool[i], FIW)) begin
        line = pool[i];
        other = pool[(i+1)%LINES];
        break;
      end
    end
    index_a = h3(0, line, FIW);
    index_b = h3(1, line, FIW);
    $display("saturation and drain");
    random_on = 0;
    // clear thread 0 of earlier loads
    for (int k = 0; k < 80; k++) begin
      int lane = 0;
      for (int e = 0; e < N && lane < 3; e++) begin
        if (e_live[e] && !e_taken[e]) begin
          remove_lane(lane, e);
          e_live[e] = 0;
          lane++;
        end
      end
      lane = 3;
      for (int e = 0; e < N && lane < 5; e++) if (e_removing[e]) begin
        remove_lane(lane, e);
        lane++;
      end
      finish_cycle(0);
    end
    repeat (3) finish_cycle(0);
    if (dis_flt_mode !== 2'b00 || model.resident[0] != 0 || model.resident[1] != 0)
      fail("saturation case does not start from an empty filter");

    // thread 1 keeps one load of its own on the line
    ents.push_back(allocate(1, line, line, 0));
    insert_pipe(0, ents[0], 0, 1);
    finish_cycle(0);
    ents.delete();
    for (int k = 0; k < 8; k++) ents.push_back(allocate(0, line, line, 0));
    for (int k = 0; k < 8; k += 2) begin
      insert_pipe(0, ents[k], 0, 1);
      insert_pipe(1, ents[k+1], 0, 1);
      finish_cycle(0);
      if (dis_flt_mode[0]) fail($sformatf("mode entered after %0d inserts", k + 2));
    end
    // the last inserts are counted one cycle after their stage 3
    finish_cycle(0);
    if (dis_flt_mode !== 2'b01) fail($sformatf("mode %b after 8 inserts, expected 01", dis_flt_mode));
    else cov_mode_entered++;
    if (dut_count(1, index_a) != 1 || dut_count(1, index_b) != 1)
      fail("thread 1 counters changed by thread 0's saturation");

    // a probe of a line no load of thread 0 is on still searches
    store_probe(0, next_rob[0] - 8'd20, other, 0);
    finish_cycle(0);
    if (scam_valid !== 1'b1) fail("store probe in full-search mode did not search");
    finish_cycle(0);

    // remove the eight loads, three per cycle
    walk = 0;
    while (walk < 8) begin
      for (int lane = 0; lane < 3 && walk < 8; lane++) begin
        remove_lane(lane, ents[walk]);
        e_live[ents[walk]] = 0;
        walk++;
      end
      finish_cycle(0);
      if (walk < 8 && !dis_flt_mode[0]) fail("mode left with loads resident");
    end
    // the last removal is counted one cycle after its lane, and the mode ends a cycle later
    finish_cycle(0);
    if (dis_flt_mode[0] !== 1'b1) fail("mode left before the last removal was counted");
    finish_cycle(0);
    if (dis_flt_mode[0] !== 1'b0) fail("mode not left after the last removal");
    else cov_mode_left++;
    for (int i = 0; i < FLT_COUNTERS; i++)
    if (dut_count(0, i) != 0) fail($sformatf("thread 0 counter %0d not cleared", i));
    store_probe(0, next_rob[0] - 8'd20, other, 0);
    finish_cycle(0);
    if (scam_valid !== 1'b0) fail("store probe searched after the filter was cleared");
    finish_cycle(0);
    random_on = 1;
  endtask

  // DIRECTED: VIOLATION TIMING AND PRIORITY
  // Full search in both threads makes every probe search.
  task automatic wait_quiet();
    random_on = 0;
    force_scam = 0;
    force_lcam = 0;
    reg_full_search = 2'b11;
    for (int k = 0; k < 200; k++) begin
      finish_cycle(0);
      if (k > 8 && dcq.size() == 0 && !req_valid && !sbw_next && reports.size() == 0 &&
          !sblev_next && dis_probe_busy == '0 &&
          !scam_asked && !lcam_asked && dut.u_viol.hold_valid_q == 2'b00)
        break;
    end
    finish_cycle(0);
  endtask

  // An invalidation searches slot 0 (thread 0) two cycles after its event,
  // and a store probed one cycle after the event reaches S5 in the same
  // cycle as that search's result. Returns in that cycle.
  task automatic line_event_meets_store(input bit [33:0] line, input bit store_thread,
                                        input bit [7:0] line_rob, input bit [7:0] store_rob,
                                        input bit [7:0] store_load_rob);
    want_inv = 1;
    want_inv_line = line;
    finish_cycle(0);
    if (!dc_sb_lev_valid) fail("directed invalidation not sent");
    finish_cycle(0);
    store_probe(store_thread, store_rob, line, 0);
    force_lcam = 1;
    forced_lcam_hit = 1;
    forced_lcam_rob = line_rob;
    finish_cycle(0);
    force_scam = 1;
    forced_scam_hit = 1;
    forced_scam_rob = store_load_rob;
    finish_cycle(0);
  endtask

  task automatic violation_cases();
    bit [7:0] base0, base1;
    bit [JW-1:0] store_sq;
    bit [33:0] line = pool[2];
    $display("violation timing and priority");
    wait_quiet();
    base0 = next_rob[0];
    base1 = next_rob[1];

    // a store violation three cycles after its PA, in S5
    store_probe(0, base0, line, 1);
    store_sq = agu_sta_sq_s3;
    finish_cycle(0);
    if (scam_valid !== 1'b1 || scam_mask[7:0] !== 8'h00 || scam_word[73:40] !== line)
      fail("S4 store CAM search missing or with the half in the wrong place");
    force_scam = 1;
    forced_scam_hit = 1;
    forced_scam_rob = base0 + 8'd5;
    finish_cycle(0);
    if (dis_viol_valid !== 1'b1 || dis_viol_rob !== base0 + 8'd5 || dis_viol_store !== 1'b1 ||
        dis_viol_sq !== store_sq)
      fail("store violation not reported in S5");
    force_scam = 0;
    finish_cycle(0);
    if (dis_viol_valid !== 1'b0) fail("store violation reported twice");
    wait_quiet();

    // a line event and a store of thread 0 meeting in one cycle: the store goes first, and
    // the line violation follows unless the store's flush covers its load
    for (int older_line = 0; older_line < 2; older_line++) begin
      line_event_meets_store(line, 0, older_line ? base0 + 8'd2 : base0 + 8'd9, base0,
                             base0 + 8'd4);
      if (dis_viol_valid !== 1'b1 || dis_viol_thread !== 1'b0 || dis_viol_rob !== base0 + 8'd4 ||
          dis_viol_store !== 1'b1)
        fail($sformatf("same-thread priority: rob %0d store %b", dis_viol_rob, dis_viol_store));
      forced_lcam_hit = 0;
      force_scam = 0;
      finish_cycle(0);
      if (older_line) begin
        if (dis_viol_valid !== 1'b1 || dis_viol_thread !== 1'b0 || dis_viol_rob !== base0 + 8'd2 ||
            dis_viol_store !== 1'b0)
          fail("held line violation of an older load not reported after the store's");
        finish_cycle(0);
      end
      if (dis_viol_valid !== 1'b0) fail("covered violation reported later");
      wait_quiet();
    end

    // a store violation of thread 1 beside a line violation of thread 0: the line waits
    line_event_meets_store(line, 1, base0 + 8'd3, base1, base1 + 8'd1);
    if (dis_viol_valid !== 1'b1 || dis_viol_thread !== 1'b1 || dis_viol_store !== 1'b1)
      fail("store violation of thread 1 did not go first");
    forced_lcam_hit = 0;
    force_scam = 0;
    // thread 1 is flushed in this cycle, which leaves thread 0's held result alone
    kill_valid[1] = 1'b1;
    kill_rob[15:8] = base1;
    finish_cycle(0);
    if (dis_viol_valid !== 1'b1 || dis_viol_thread !== 1'b0 || dis_viol_rob !== base0 + 8'd3)
      fail("held line violation of thread 0 not reported after thread 1's flush");
    wait_quiet();

    // a held line violation whose load a kill of its thread removes is dropped
    line_event_meets_store(line, 1, base0 + 8'd3, base1, base1 + 8'd1);
    forced_lcam_hit = 0;
    force_scam = 0;
    kill_valid[0] = 1'b1;
    kill_rob[7:0] = base0 + 8'd1;
    finish_cycle(0);
    if (dis_viol_valid !== 1'b0) fail("line violation of a killed load reported");
    wait_quiet();
    reg_full_search = 2'b00;
    random_on = 1;
  endtask

  // RANDOM PHASES
  task automatic random_phase(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      drive_random();
      finish_cycle(1);
    end
  endtask

  initial begin
    model = new(FLT_COUNTERS);
    for (int i = 0; i < LINES; i++) pool[i] = {$urandom, $urandom};
    next_rob[0] = 8'd0;
    next_rob[1] = 8'd100;
    for (int e = 0; e < N; e++) e_epoch[e] = 0;
    do_reset();

    $display("random traffic");
    random_phase(RANDOM_CYCLES / 4);
    saturation_case();
    violation_cases();

    $display("heavy line events and full search");
    p_inv = 60;
    p_write = 80;
    p_full = 60;
    p_lcam_hit = 50;
    p_scam_hit = 50;
    p_sta = 60;
    random_phase(RANDOM_CYCLES / 4);

    $display("line events at the queue's full rate");
    p_inv = 100;
    p_write = 100;
    p_full = 100;
    p_lcam_hit = 80;
    random_phase(RANDOM_CYCLES / 4);

    $display("dense loads and kills");
    p_inv = 20;
    p_write = 40;
    p_full = 0;
    p_alloc = 90;
    p_ins = 90;
    p_commit = 20;
    p_kill = 6;
    random_phase(RANDOM_CYCLES / 4);

    $display("reset in mid-traffic");
    do_reset();
    p_alloc = 50;
    p_commit = 40;
    p_kill = 3;
    random_phase(RANDOM_CYCLES / 4);

    $display("coverage: lev blocked %0d, sb blocked %0d, queue full %0d, three arrivals %0d",
             cov_lev_blocked, cov_sb_blocked, cov_queue_full, cov_three_arrivals);
    $display("coverage: slots %0d %0d %0d %0d, held %0d, needless %0d, replays %0d",
             cov_slot_used[0], cov_slot_used[1], cov_slot_used[2], cov_slot_used[3], cov_held,
             cov_needless, cov_replay);
    $display("coverage: store violations %0d, line violations %0d, mode in %0d out %0d",
             cov_viol_store, cov_viol_line, cov_mode_entered, cov_mode_left);
    $display("coverage: writes reported before the search ended %0d, after %0d",
             model.reports_first, model.searches_first);
    if (cov_lev_blocked == 0 || cov_sb_blocked == 0 || cov_queue_full == 0 ||
        cov_three_arrivals == 0 || cov_held == 0 || cov_needless == 0 || cov_replay == 0 ||
        cov_viol_store == 0 || cov_viol_line == 0 || cov_mode_entered == 0 ||
        cov_mode_left == 0 || cov_inv_and_sbw == 0 || model.reports_first == 0 ||
        model.searches_first == 0)
      fail("a planned case was not reached");
    for (int s = 0; s < LK_PROBE_QUEUE; s++) if (cov_slot_used[s] == 0) fail($sformatf("slot %0d never used", s));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

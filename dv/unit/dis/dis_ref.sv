module dis_ref #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    agu_flt_valid_s3,
    agu_flt_thread_s3,
    agu_flt_lq_s3,
    agu_flt_epoch_s3,
    agu_flt_half_s3,
    agu_flt_line_s3,
    lq_epoch,
    lq_flt_ins,
    s3_flt_valid,
    s3_flt_lq,
    s3_flt_epoch,
    s3_flt_half,
    s3_flt_idx,
    dis_probe_replay_s3,
    dis_probe_slot_s3,
    rm_thread,
    rm_flt_valid,
    rm_flt_idx,
    flt_walk_ready,
    agu_sta_valid_s3,
    agu_sta_thread_s3,
    agu_sta_rob_s3,
    agu_sta_sq_s3,
    agu_sta_half_s3,
    agu_sta_word_s3,
    agu_sta_mask_s3,
    scam_valid,
    scam_thread,
    scam_rob,
    scam_word,
    scam_mask,
    scam_hit,
    scam_ld_rob,
    scam_ld_pc,
    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv,
    dis_lev_ready,
    dc_sbw_valid,
    dc_sbw_thread,
    dc_sbw_line,
    sb_dc_wr_valid,
    dc_sb_wr_ready,
    sb_dc_wr_banks,
    sb_lev_valid,
    sb_lev_thread,
    sb_lev_line,
    dis_sb_ready,
    lsnap_valid,
    lsnap_thread,
    lcam_valid,
    lcam_hot,
    lcam_line,
    lcam_hit,
    lcam_ld_rob,
    lcam_ld_pc,
    dis_probe_busy,
    dis_probe_done,
    kill_valid,
    kill_rob,
    dis_viol_valid,
    dis_viol_thread,
    dis_viol_rob,
    dis_viol_pc,
    dis_viol_store,
    dis_viol_sq,
    reg_full_search,
    dis_flt_mode,
    dis_event_inc
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"
  `include "lk_h3_table.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HIW = 2 * FIW;
  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam LW = LK_LINE_W;
  localparam WW = LK_PA_W - LK_WORD_OFF_W;
  localparam LANES = LK_CMT_LOADS_MAX + 2;
  localparam MAX_REPORTS = 40;

  input logic clk;
  input logic rst_n;
  input logic [1:0] agu_flt_valid_s3;
  input logic [1:0] agu_flt_thread_s3;
  input logic [2*IW-1:0] agu_flt_lq_s3;
  input logic [1:0] agu_flt_epoch_s3;
  input logic [1:0] agu_flt_half_s3;
  input logic [2*LW-1:0] agu_flt_line_s3;
  input logic [N-1:0] lq_epoch;
  input logic [2*N-1:0] lq_flt_ins;
  input logic [1:0] s3_flt_valid;
  input logic [2*IW-1:0] s3_flt_lq;
  input logic [1:0] s3_flt_epoch;
  input logic [1:0] s3_flt_half;
  input logic [2*HIW-1:0] s3_flt_idx;
  input logic [1:0] dis_probe_replay_s3;
  input logic [2*SLOT_W-1:0] dis_probe_slot_s3;
  input logic [LANES-1:0] rm_thread;
  input logic [2*LANES-1:0] rm_flt_valid;
  input logic [2*LANES*HIW-1:0] rm_flt_idx;
  input logic flt_walk_ready;
  input logic agu_sta_valid_s3;
  input logic agu_sta_thread_s3;
  input logic [7:0] agu_sta_rob_s3;
  input logic [JW-1:0] agu_sta_sq_s3;
  input logic agu_sta_half_s3;
  input logic [WW-1:0] agu_sta_word_s3;
  input logic [7:0] agu_sta_mask_s3;
  input logic scam_valid;
  input logic scam_thread;
  input logic [7:0] scam_rob;
  input logic [2*WW-1:0] scam_word;
  input logic [15:0] scam_mask;
  input logic scam_hit;
  input logic [7:0] scam_ld_rob;
  input logic [LK_PC_W-1:0] scam_ld_pc;
  input logic dc_sb_lev_valid;
  input logic [LW-1:0] dc_sb_lev_line;
  input logic dc_sb_lev_inv;
  input logic dis_lev_ready;
  input logic dc_sbw_valid;
  input logic dc_sbw_thread;
  input logic [LW-1:0] dc_sbw_line;
  input logic sb_dc_wr_valid;
  input logic dc_sb_wr_ready;
  input logic [LK_BANKS-1:0] sb_dc_wr_banks;
  input logic sb_lev_valid;
  input logic sb_lev_thread;
  input logic [LW-1:0] sb_lev_line;
  input logic dis_sb_ready;
  input logic [Q-1:0] lsnap_valid;
  input logic [Q-1:0] lsnap_thread;
  input logic lcam_valid;
  input logic [LK_PROBE_QUEUE-1:0] lcam_hot;
  input logic [LW-1:0] lcam_line;
  input logic lcam_hit;
  input logic [7:0] lcam_ld_rob;
  input logic [LK_PC_W-1:0] lcam_ld_pc;
  input logic [2*Q-1:0] dis_probe_busy;
  input logic [Q-1:0] dis_probe_done;
  input logic [1:0] kill_valid;
  input logic [15:0] kill_rob;
  input logic dis_viol_valid;
  input logic dis_viol_thread;
  input logic [7:0] dis_viol_rob;
  input logic [LK_PC_W-1:0] dis_viol_pc;
  input logic dis_viol_store;
  input logic [JW-1:0] dis_viol_sq;
  input logic [1:0] reg_full_search;
  input logic [1:0] dis_flt_mode;
  input logic [63:0] dis_event_inc;

  // HELPERS
  function automatic int h3(input bit [LK_H3_ROWS*LK_H3_IN_W-1:0] matrix, input bit [LW-1:0] line);
    int index = 0;
    for (int j = 0; j < FIW; j++) index |= int'(^(matrix[j*LK_H3_IN_W+:LK_H3_IN_W] & line)) << j;
    return index;
  endfunction

  function automatic bit covers(input bit valid, input bit [7:0] from, input bit [7:0] rob);
    return valid && 8'(rob - from) < 8'd128;
  endfunction

  function automatic bit older(input bit [7:0] a, input bit [7:0] b);
    return 8'(b - a) >= 8'd1 && 8'(b - a) <= 8'd127;
  endfunction

  typedef struct {
    bit valid;
    bit [7:0] rob;
    bit [LK_PC_W-1:0] pc;
    bit [Q-1:0] slots;
  } line_viol_t;

  // FILTER STATE
  int count[2][FLT_COUNTERS];
  bit mode[2];
  int resident[2];
  bit ins_valid_q[2];
  bit ins_thread_q[2];
  int ins_a_q[2];
  int ins_b_q[2];
  bit rm_valid_q[2*LANES];
  bit rm_thread_q[2*LANES];
  int rm_a_q[2*LANES];
  int rm_b_q[2*LANES];
  bit live;  // high from the second cycle after reset

  // STORE PROBES
  bit s4_valid;
  bit s4_thread;
  bit [7:0] s4_rob;
  bit [JW-1:0] s4_sq;
  bit s4_half;
  bit [WW-1:0] s4_word;
  bit [7:0] s4_mask;
  bit s5_valid;
  bit s5_thread;
  bit [JW-1:0] s5_sq;

  // PROBE QUEUE
  bit q_valid[Q];
  bit q_thread[Q];
  bit [LW-1:0] q_line[Q];
  int q_a[Q];
  int q_b[Q];
  longint q_age[Q];
  bit q_probed[Q];
  bit q_writing[Q];  // store buffer write entry, write not yet complete
  bit q_search_over[Q];  // search ended while the write went on
  longint next_age;
  bit search_valid;
  bit search_hit;
  int search_slot;
  bit result_valid;
  int result_slot;
  bit done_q[Q];
  int writes_out;
  bit wr_valid_q;
  bit wr_ready_q;

  // VIOLATIONS
  line_viol_t held[2];
  bit kill_valid_q[2];
  bit [7:0] kill_rob_q[2];
  bit owed[2];

  longint cycle = 0;
  int reports = 0;
  int mismatches = 0;
  int seen_store_viol = 0;
  int seen_line_viol = 0;
  int seen_held = 0;
  int seen_search = 0;
  int seen_replay = 0;
  int seen_mode = 0;
  int seen_write_hold = 0;

  function automatic void mismatch(input string what);
    mismatches++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $error("dis_ref cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic clear_state();
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < FLT_COUNTERS; i++) count[t][i] = 0;
      mode[t] = 0;
      resident[t] = 0;
      ins_valid_q[t] = 0;
      held[t].valid = 0;
      held[t].slots = '0;
      kill_valid_q[t] = 0;
      owed[t] = 0;
    end
    for (int h = 0; h < 2 * LANES; h++) rm_valid_q[h] = 0;
    live = 0;
    s4_valid = 0;
    s5_valid = 0;
    for (int s = 0; s < Q; s++) begin
      q_valid[s] = 0;
      q_probed[s] = 0;
      q_writing[s] = 0;
      q_search_over[s] = 0;
      done_q[s] = 0;
    end
    next_age = 0;
    search_valid = 0;
    result_valid = 0;
    writes_out = 0;
    wr_valid_q = 0;
    wr_ready_q = 0;
  endtask

  // A probe sees the registered inserts that the counters take in this cycle.
  function automatic bit probe_hit(input bit t, input int a, input int b);
    int value_a = count[t][a];
    int value_b = count[t][b];
    if (reg_full_search[t] || mode[t]) return 1;
    for (int p = 0; p < 2; p++) begin
      if (ins_valid_q[p] && ins_thread_q[p] == t) begin
        value_a += int'(ins_a_q[p] == a) + int'(ins_b_q[p] == a);
        value_b += int'(ins_a_q[p] == b) + int'(ins_b_q[p] == b);
      end
    end
    return value_a > 0 && value_b > 0;
  endfunction

  function automatic line_viol_t merge(input line_viol_t x, input line_viol_t y);
    line_viol_t m;
    if (!x.valid) return y;
    if (!y.valid) return x;
    m = older(y.rob, x.rob) ? y : x;
    m.slots = x.slots | y.slots;
    return m;
  endfunction

  // ONE CYCLE
  // Inputs settle early in the cycle, so the model reads them and the outputs
  // just after the falling edge and advances its registers there.
  task automatic step();
    bit exp_ins[2];
    int exp_a[2];
    int exp_b[2];
    bit arrive_valid[3];
    bit arrive_thread[3];
    bit [LW-1:0] arrive_line[3];
    int arrive_slot[3];
    bit [Q-1:0] exp_snap;
    bit [Q-1:0] exp_snap_thread;
    bit [Q-1:0] ends;
    bit [Q-1:0] write_done;
    bit [Q-1:0] over;
    int in_use;
    int arrivals;
    int writes_now;
    int need;
    bit exp_lev_ready;
    bit exp_sb_ready;
    int probe_slot;
    bit probe_hits;
    int probes[2];
    int searches[2];
    int needless[2];
    int violations[2];
    bit store_cand;
    line_viol_t line_cand[2];
    line_viol_t lh[2];
    bit cand[2];
    bit cand_store[2];
    bit [7:0] cand_rob[2];
    bit [LK_PC_W-1:0] cand_pc[2];
    bit exp_viol;
    bit report_thread;
    bit exp_pending[2];
    bit next_s4;

    probes = '{0, 0};
    searches = '{0, 0};
    needless = '{0, 0};
    violations = '{0, 0};
    ends = '0;

    // STAGE 3 INSERTS
    for (int p = 0; p < 2; p++) begin
      int e = agu_flt_lq_s3[p*IW+:IW];
      bit [LW-1:0] line = agu_flt_line_s3[p*LW+:LW];
      exp_ins[p] = agu_flt_valid_s3[p] && e < N &&
          !lq_flt_ins[agu_flt_half_s3[p]*N+e] && lq_epoch[e] == agu_flt_epoch_s3[p];
      exp_a[p] = h3(LK_H3_MATRIX_A, line);
      exp_b[p] = h3(LK_H3_MATRIX_B, line);
      if (s3_flt_valid[p] !== exp_ins[p])
        mismatch($sformatf("pipe %0d s3_flt_valid %b, expected %b", p, s3_flt_valid[p], exp_ins[p]
                 ));
      else if (exp_ins[p] &&
               (s3_flt_lq[p*IW+:IW] !== agu_flt_lq_s3[p*IW+:IW] ||
                s3_flt_epoch[p] !== agu_flt_epoch_s3[p] ||
                s3_flt_half[p] !== agu_flt_half_s3[p] ||
                s3_flt_idx[p*HIW+:FIW] !== FIW'(exp_a[p]) ||
                s3_flt_idx[p*HIW+FIW+:FIW] !== FIW'(exp_b[p])))
        mismatch($sformatf(
                 "pipe %0d insert fields: idx %h, expected a %0d b %0d",
                 p,
                 s3_flt_idx[p*HIW+:HIW],
                 exp_a[p],
                 exp_b[p]
                 ));
    end
    if (flt_walk_ready !== live)
      mismatch($sformatf("flt_walk_ready %b, expected %b", flt_walk_ready, live));
    for (int t = 0; t < 2; t++)
      if (dis_flt_mode[t] !== mode[t])
        mismatch($sformatf("thread %0d dis_flt_mode %b, expected %b", t, dis_flt_mode[t], mode[t]));

    // STORE PROBE AND S4 SEARCH
    if (scam_valid !== s4_valid)
      mismatch($sformatf("scam_valid %b, expected %b", scam_valid, s4_valid));
    else if (s4_valid) begin
      bit [15:0] mask = s4_half ? {s4_mask, 8'h00} : {8'h00, s4_mask};
      if (scam_thread !== s4_thread || scam_rob !== s4_rob || scam_mask !== mask ||
          scam_word[s4_half*WW+:WW] !== s4_word)
        mismatch($sformatf(
                 "store CAM fields: t%0d rob %h mask %h, expected t%0d rob %h mask %h",
                 scam_thread,
                 scam_rob,
                 scam_mask,
                 s4_thread,
                 s4_rob,
                 mask
                 ));
      searches[s4_thread]++;
    end
    next_s4 = 0;
    if (agu_sta_valid_s3) begin
      bit [LW-1:0] line = agu_sta_word_s3[WW-1:LK_LINE_OFF_W-LK_WORD_OFF_W];
      // A store half that a kill covers still probes, and counts as a probe.
      probes[agu_sta_thread_s3]++;
      next_s4 = probe_hit(agu_sta_thread_s3, h3(LK_H3_MATRIX_A, line), h3(LK_H3_MATRIX_B, line)) &&
          !covers(kill_valid[agu_sta_thread_s3], kill_rob[agu_sta_thread_s3*8+:8], agu_sta_rob_s3);
    end

    // EVENT ARRIVALS
    // Order: invalidation of thread 0, of thread 1, then the store buffer write.
    arrive_valid[0] = dc_sb_lev_valid && dc_sb_lev_inv;
    arrive_valid[1] = dc_sb_lev_valid && dc_sb_lev_inv;
    arrive_valid[2] = dc_sbw_valid;
    arrive_thread[0] = 0;
    arrive_thread[1] = 1;
    arrive_thread[2] = !dc_sbw_thread;
    arrive_line[0] = dc_sb_lev_line;
    arrive_line[1] = dc_sb_lev_line;
    arrive_line[2] = dc_sbw_line;
    exp_snap = '0;
    exp_snap_thread = '0;
    in_use = 0;
    for (int s = 0; s < Q; s++) in_use += int'(q_valid[s]);
    arrivals = 0;
    for (int k = 0; k < 3; k++) begin
      arrive_slot[k] = -1;
      if (arrive_valid[k]) begin
        arrivals++;
        for (int s = 0; s < Q; s++) begin
          if (!q_valid[s] && !exp_snap[s]) begin
            arrive_slot[k] = s;
            exp_snap[s] = 1;
            exp_snap_thread[s] = arrive_thread[k];
            break;
          end
        end
        if (arrive_slot[k] < 0) mismatch("line event finds the probe queue full");
      end
    end
    for (int s = 0; s < Q; s++) begin
      if (lsnap_valid[s] !== exp_snap[s] || (exp_snap[s] && lsnap_thread[s] !== exp_snap_thread[s]))
        mismatch($sformatf(
                 "slot %0d lsnap %b/%b, expected %b/%b",
                 s,
                 lsnap_valid[s],
                 lsnap_thread[s],
                 exp_snap[s],
                 exp_snap_thread[s]
                 ));
      if (dis_probe_done[s] !== done_q[s])
        mismatch($sformatf(
                 "slot %0d dis_probe_done %b, expected %b", s, dis_probe_done[s], done_q[s]));
    end

    // ROOM
    // The note states the thresholds for a four-entry queue. The interface
    // holds an event source back only while the queue is full, so we scale
    // them to LK_PROBE_QUEUE.
    writes_now = writes_out - int'(dc_sbw_valid) +
        int'(sb_dc_wr_valid && sb_dc_wr_banks != 0 && (!wr_valid_q || wr_ready_q));
    need = in_use + arrivals + writes_now;
    exp_lev_ready = live && need + 2 <= Q;
    exp_sb_ready = live && need + 1 + (exp_lev_ready ? 2 : 0) <= Q;
    if (dis_lev_ready !== exp_lev_ready)
      mismatch($sformatf(
               "dis_lev_ready %b, expected %b (need %0d)", dis_lev_ready, exp_lev_ready, need));
    if (dis_sb_ready !== exp_sb_ready)
      mismatch($sformatf("dis_sb_ready %b, expected %b (need %0d)", dis_sb_ready, exp_sb_ready, need
               ));

    // PENDING SEARCHES AND PROBE REPLAYS
    for (int t = 0; t < 2; t++) begin
      exp_pending[t] = 0;
      for (int s = 0; s < Q; s++) if (q_valid[s] && q_thread[s] == t) exp_pending[t] = 1;
      for (int k = 0; k < 3; k++) if (arrive_valid[k] && arrive_thread[k] == t) exp_pending[t] = 1;
      if (|dis_probe_busy[t*Q+:Q] !== exp_pending[t])
        mismatch($sformatf(
                 "thread %0d busy slots %b, expected a pending search %b", t,
                 dis_probe_busy[t*Q+:Q], exp_pending[t]
                 ));
      for (int s = 0; s < Q; s++) begin
        bit exp_busy = (q_valid[s] && q_thread[s] == t) || (exp_snap[s] && exp_snap_thread[s] == t);
        if (dis_probe_busy[t*Q+s] !== exp_busy)
          mismatch($sformatf(
                   "thread %0d slot %0d dis_probe_busy %b, expected %b",
                   t,
                   s,
                   dis_probe_busy[t*Q+s],
                   exp_busy
                   ));
      end
    end
    for (int p = 0; p < 2; p++) begin
      int slot = -1;
      if (agu_flt_valid_s3[p]) begin
        for (int s = 0; s < Q; s++) begin
          if (slot < 0 && q_valid[s] && q_thread[s] == agu_flt_thread_s3[p] &&
              q_line[s] == agu_flt_line_s3[p*LW+:LW])
            slot = s;
        end
      end
      if (slot >= 0) seen_replay++;
      if (dis_probe_replay_s3[p] !== (slot >= 0))
        mismatch(
            $sformatf(
            "pipe %0d dis_probe_replay_s3 %b, expected %b", p, dis_probe_replay_s3[p], slot >= 0));
      else if (slot >= 0 && dis_probe_slot_s3[p*SLOT_W+:SLOT_W] !== SLOT_W'(slot))
        mismatch($sformatf(
                 "pipe %0d dis_probe_slot_s3 %0d, expected %0d",
                 p,
                 dis_probe_slot_s3[p*SLOT_W+:SLOT_W],
                 slot
                 ));
    end

    // PROBE STAGE
    probe_slot = -1;
    for (int s = 0; s < Q; s++) begin
      if (q_valid[s] && !q_probed[s] && (probe_slot < 0 || q_age[s] < q_age[probe_slot]))
        probe_slot = s;
    end
    probe_hits = 0;
    if (probe_slot >= 0) begin
      probes[q_thread[probe_slot]]++;
      probe_hits = probe_hit(q_thread[probe_slot], q_a[probe_slot], q_b[probe_slot]);
    end

    // SEARCH STAGE
    if (search_valid && !search_hit) ends[search_slot] = 1;
    if (lcam_valid !== (search_valid && search_hit))
      mismatch($sformatf("lcam_valid %b, expected %b", lcam_valid, search_valid && search_hit));
    else if (lcam_valid && (lcam_hot !== LK_PROBE_QUEUE'(1) << search_slot ||
                            lcam_line !== q_line[search_slot]))
      mismatch($sformatf(
               "line search slots %b line %h, expected %0d %h",
               lcam_hot,
               lcam_line,
               search_slot,
               q_line[search_slot]
               ));
    if (search_valid && search_hit) begin
      searches[q_thread[search_slot]]++;
      seen_search++;
    end

    // RESULT STAGE
    store_cand = 0;
    if (s5_valid) begin
      if (!scam_hit) needless[s5_thread]++;
      else if (!covers(kill_valid_q[s5_thread], kill_rob_q[s5_thread], scam_ld_rob)) store_cand = 1;
    end
    for (int t = 0; t < 2; t++) begin
      line_cand[t].valid = 0;
      line_cand[t].slots = '0;
    end
    if (result_valid) begin
      bit t = q_thread[result_slot];
      if (!lcam_hit) begin
        needless[t]++;
        ends[result_slot] = 1;
      end else if (covers(kill_valid_q[t], kill_rob_q[t], lcam_ld_rob)) begin
        ends[result_slot] = 1;
      end else begin
        line_cand[t].valid = 1;
        line_cand[t].rob = lcam_ld_rob;
        line_cand[t].pc = lcam_ld_pc;
        line_cand[t].slots = Q'(1) << result_slot;
      end
    end

    // VIOLATION CHOICE
    // The interface has the store check go first, and the line search
    // report later while its load is live.
    for (int t = 0; t < 2; t++) begin
      lh[t] = merge(line_cand[t], held[t]);
      cand_store[t] = store_cand && s5_thread == t;
      cand[t] = lh[t].valid || (store_cand && s5_thread == t);
      cand_rob[t] = cand_store[t] ? scam_ld_rob : lh[t].rob;
      cand_pc[t] = cand_store[t] ? scam_ld_pc : lh[t].pc;
    end
    exp_viol = cand[0] || cand[1];
    report_thread = cand[1] && !cand[0];
    if (store_cand) begin
      report_thread = s5_thread;
    end else if (cand[0] && cand[1]) begin
      // The interface leaves the order of the two threads free and the note
      // asks them to alternate, so we follow the design's choice and fail a
      // thread that loses twice without being reported in between.
      report_thread = dis_viol_valid === 1'b1 ? dis_viol_thread : 1'b0;
      if (owed[report_thread^1'b1])
        mismatch($sformatf(
                 "thread %0d violation held again after losing to thread %0d",
                 report_thread ^ 1'b1,
                 report_thread
                 ));
      owed[report_thread^1'b1] = 1;
    end
    if (dis_viol_valid !== exp_viol)
      mismatch($sformatf("dis_viol_valid %b, expected %b", dis_viol_valid, exp_viol));
    else if (exp_viol) begin
      bit t = report_thread;
      bit [JW-1:0] sq = cand_store[t] ? s5_sq : '0;
      if (dis_viol_thread !== t || dis_viol_rob !== cand_rob[t] || dis_viol_pc !== cand_pc[t] ||
          dis_viol_store !== cand_store[t] || dis_viol_sq !== sq)
        mismatch($sformatf(
                 "violation t%0d rob %h pc %h store %b sq %0d, expected t%0d rob %h pc %h store %b sq %0d",
                 dis_viol_thread,
                 dis_viol_rob,
                 dis_viol_pc,
                 dis_viol_store,
                 dis_viol_sq,
                 t,
                 cand_rob[t],
                 cand_pc[t],
                 cand_store[t],
                 sq
                 ));
      violations[t]++;
      if (cand_store[t]) seen_store_viol++;
      else seen_line_viol++;
    end

    // Searches covered by the report end now. The other thread's candidate
    // is held, unless a kill of its thread in this cycle covers it.
    for (int t = 0; t < 2; t++) begin
      if (exp_viol && report_thread == t && cand_store[t] && lh[t].valid && older(
              lh[t].rob, scam_ld_rob
          ) && !covers(
              kill_valid[t], kill_rob[t*8+:8], lh[t].rob
          )) begin
        held[t] = lh[t];
        seen_held++;
      end else if (exp_viol && report_thread == t) begin
        ends |= lh[t].slots;
        held[t].valid = 0;
        held[t].slots = '0;
        owed[t] = 0;
      end else if (lh[t].valid && !covers(kill_valid[t], kill_rob[t*8+:8], lh[t].rob)) begin
        held[t] = lh[t];
        seen_held++;
      end else begin
        ends |= lh[t].slots;
        held[t].valid = 0;
        held[t].slots = '0;
        owed[t] = 0;
      end
    end

    // COUNTER EVENTS
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < LK_CNT_COUNT; k++) begin
        int value;
        case (k)
          LK_CNT_FLT_PROBES: value = probes[t];
          LK_CNT_LQ_SEARCHES: value = searches[t];
          LK_CNT_NEEDLESS: value = needless[t];
          LK_CNT_VIOLATIONS: value = violations[t];
          default: value = 0;
        endcase
        if (dis_event_inc[(LK_CNT_COUNT*t+k)*LK_CNT_INC_W+:LK_CNT_INC_W] !== LK_CNT_INC_W'(value))
          mismatch($sformatf(
                   "thread %0d counter %0d events %0d, expected %0d",
                   t,
                   k,
                   dis_event_inc[(LK_CNT_COUNT*t+k)*LK_CNT_INC_W+:LK_CNT_INC_W],
                   value
                   ));
      end
    end

    // FILTER UPDATE
    for (int t = 0; t < 2; t++) begin
      int change[FLT_COUNTERS];
      int inserted = 0;
      int removed = 0;
      bit over = 0;
      for (int i = 0; i < FLT_COUNTERS; i++) change[i] = 0;
      for (int p = 0; p < 2; p++) begin
        if (ins_valid_q[p] && ins_thread_q[p] == t) begin
          change[ins_a_q[p]]++;
          change[ins_b_q[p]]++;
          inserted++;
        end
      end
      if (mode[t]) begin
        for (int h = 0; h < 2 * LANES; h++) if (rm_valid_q[h] && rm_thread_q[h] == t) removed++;
        // A thread has no resident half in a cycle that starts with a zero
        // count, so the mode ends a cycle after its last removal is counted.
        if (resident[t] == 0) begin
          for (int i = 0; i < FLT_COUNTERS; i++) count[t][i] = change[i];
          mode[t] = 0;
        end
      end else begin
        for (int h = 0; h < 2 * LANES; h++) begin
          if (rm_valid_q[h] && rm_thread_q[h] == t) begin
            change[rm_a_q[h]]--;
            change[rm_b_q[h]]--;
            removed++;
          end
        end
        for (int i = 0; i < FLT_COUNTERS; i++) begin
          if (count[t][i] + change[i] > 7) over = 1;
          if (count[t][i] + change[i] < 0)
            mismatch($sformatf("thread %0d counter %0d removed below zero", t, i));
        end
        if (over) begin
          mode[t] = 1;
          seen_mode++;
        end else for (int i = 0; i < FLT_COUNTERS; i++) count[t][i] += change[i];
      end
      resident[t] += inserted - removed;
    end
    for (int p = 0; p < 2; p++) begin
      ins_valid_q[p] = exp_ins[p];
      ins_thread_q[p] = agu_flt_thread_s3[p];
      ins_a_q[p] = exp_a[p];
      ins_b_q[p] = exp_b[p];
    end
    for (int h = 0; h < 2 * LANES; h++) begin
      rm_valid_q[h] = rm_flt_valid[h];
      rm_thread_q[h] = rm_thread[h/2];
      rm_a_q[h] = rm_flt_idx[h*HIW+:FIW];
      rm_b_q[h] = rm_flt_idx[h*HIW+FIW+:FIW];
    end

    // QUEUE UPDATE
    result_valid = search_valid && search_hit;
    result_slot  = search_slot;
    search_valid = probe_slot >= 0;
    search_hit   = probe_hits;
    search_slot  = probe_slot;
    if (probe_slot >= 0) q_probed[probe_slot] = 1;
    // A store buffer write entry also waits for the store buffer's report of
    // the writing thread and its line. The search may end first or last.
    for (int s = 0; s < Q; s++) begin
      write_done[s] = q_valid[s] && q_writing[s] && sb_lev_valid &&
          sb_lev_thread == !q_thread[s] && sb_lev_line == q_line[s];
      over[s] = q_valid[s] && (ends[s] || q_search_over[s]) && (!q_writing[s] || write_done[s]);
      if (q_valid[s] && ends[s] && q_writing[s] && !write_done[s]) seen_write_hold++;
    end
    for (int s = 0; s < Q; s++) begin
      done_q[s] = over[s];
      if (over[s]) begin
        q_valid[s] = 0;
        q_writing[s] = 0;
        q_search_over[s] = 0;
      end else if (q_valid[s]) begin
        if (ends[s]) q_search_over[s] = 1;
        if (write_done[s]) q_writing[s] = 0;
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (arrive_slot[k] >= 0) begin
        int s = arrive_slot[k];
        q_valid[s] = 1;
        q_thread[s] = arrive_thread[k];
        q_line[s] = arrive_line[k];
        q_a[s] = h3(LK_H3_MATRIX_A, arrive_line[k]);
        q_b[s] = h3(LK_H3_MATRIX_B, arrive_line[k]);
        q_age[s] = next_age++;
        q_probed[s] = 0;
        q_writing[s] = k == 2;
        q_search_over[s] = 0;
      end
    end
    writes_out = writes_now;
    wr_valid_q = sb_dc_wr_valid;
    wr_ready_q = dc_sb_wr_ready;

    // STORE AND KILL REGISTERS
    s5_valid = s4_valid;
    s5_thread = s4_thread;
    s5_sq = s4_sq;
    s4_valid = next_s4;
    s4_thread = agu_sta_thread_s3;
    s4_rob = agu_sta_rob_s3;
    s4_sq = agu_sta_sq_s3;
    s4_half = agu_sta_half_s3;
    s4_word = agu_sta_word_s3;
    s4_mask = agu_sta_mask_s3;
    for (int t = 0; t < 2; t++) begin
      kill_valid_q[t] = kill_valid[t];
      kill_rob_q[t]   = kill_rob[t*8+:8];
    end
    live = 1;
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
    if (mismatches > 0) $error("dis_ref: %0d mismatches with the reference model", mismatches);
    else $display("dis_ref: %0d cycles without a mismatch", cycle);
    $display(
        "dis_ref: %0d store and %0d line violations, %0d held, %0d line searches, %0d probe replays, %0d mode entries, %0d searches held for a write",
        seen_store_viol, seen_line_viol, seen_held, seen_search, seen_replay, seen_mode,
        seen_write_hold);
  end

endmodule

bind lk_dis dis_ref #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_dis_ref (.*);

module tb;
  import lq_model_pkg::*;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter CYCLES = 12000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HIW = 2 * FIW;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [3:0] alloc_thread;
  logic [11:0] alloc_kind;
  logic [3:0] alloc_aq;
  logic [31:0] alloc_rob;
  logic [4*48-1:0] alloc_pc;
  logic [3:0] alloc_lq_we;
  logic [4*IW-1:0] alloc_lq;
  logic [3*N-1:0] alloc_lq_pick;
  logic [2:0] alloc_lq_take;
  logic [3:0] alloc_sq_we;
  logic [1:0] fence_busy;
  logic ord_valid, ord_thread;
  logic [7:0] ord_rob;
  logic [1:0] s2_valid;
  logic [2*IW-1:0] s2_lq;
  logic [1:0] s2_epoch, s2_half;
  logic [2*37-1:0] s2_word;
  logic [15:0] s2_mask;
  logic [95:0] s2_va;
  logic [3:0] s2_size;
  logic [1:0] s2_signed, s2_split;
  logic [1:0] s3_flt_valid;
  logic [2*IW-1:0] s3_flt_lq;
  logic [1:0] s3_flt_epoch, s3_flt_half;
  logic [2*HIW-1:0] s3_flt_idx;
  logic [1:0] s4_valid;
  logic [2*IW-1:0] s4_lq;
  logic [1:0] s4_epoch, s4_half, s4_exec, s4_fwd_sq, s4_fwd_sb;
  logic [15:0] s4_fwd_rob;
  logic [1:0] park_valid;
  logic [2*IW-1:0] park_lq;
  logic [1:0] park_epoch;
  logic [5:0] park_reason;
  logic [15:0] park_event;
  logic wake_std_valid, wake_std_thread;
  logic [7:0] wake_std_rob;
  logic wake_drain_valid, wake_drain_thread;
  logic [7:0] wake_drain_rob;
  logic wake_fill_valid;
  logic [3:0] wake_fill_mshr;
  wire rei_valid;
  logic rei_ready;
  wire rei_thread;
  wire [IW-1:0] rei_lq;
  wire rei_epoch;
  wire [7:0] rei_rob;
  wire [47:0] rei_va;
  wire [1:0] rei_size;
  wire rei_signed, rei_split;
  logic [3:0] cmt_valid, cmt_thread;
  logic [31:0] cmt_rob;
  logic [11:0] cmt_kind;
  logic [1:0] kill_valid;
  logic [15:0] kill_rob;
  logic [1:0] port_kill_valid;
  logic [7:0] port_kill_rob;
  logic [1:0] port_viol_kill;
  logic [7:0] port_viol_rob;
  logic flt_walk_ready;
  wire [4:0] rm_thread;
  wire [9:0] rm_flt_valid;
  wire [10*HIW-1:0] rm_flt_idx;
  wire [N-1:0] lq_free, lq_epoch;
  wire [N*8-1:0] lq_rob;
  wire [2*N-1:0] lq_flt_ins;
  logic scam_valid, scam_thread;
  logic [7:0] scam_rob;
  logic [73:0] scam_word;
  logic [15:0] scam_mask;
  wire scam_hit;
  wire [7:0] scam_ld_rob;
  wire [47:0] scam_ld_pc;
  logic [7:0] lsnap_valid, lsnap_thread;
  logic [3:0] lsnap_pipe_valid, lsnap_pipe_half;
  logic [4*IW-1:0] lsnap_pipe_lq;
  logic lcam_valid;
  logic [2:0] lcam_slot;
  logic [33:0] lcam_line;
  wire lcam_hit;
  wire [7:0] lcam_ld_rob;
  wire [47:0] lcam_ld_pc;

  // The bench's kill of each thread reaches the queue over both kill sources.
  kill_split u_kill_split (
      .clk       (clk),
      .kill_valid(kill_valid),
      .kill_rob  (kill_rob),
      .core_valid(port_kill_valid),
      .core_rob  (port_kill_rob),
      .viol_kill (port_viol_kill),
      .viol_rob  (port_viol_rob)
  );

  lk_lq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_thread(alloc_thread),
      .alloc_kind(alloc_kind),
      .alloc_aq(alloc_aq),
      .alloc_rob(alloc_rob),
      .alloc_pc(alloc_pc),
      .alloc_lq_we(alloc_lq_we),
      .alloc_lq(alloc_lq),
      .alloc_lq_pick(alloc_lq_pick),
      .alloc_lq_take(alloc_lq_take),
      .alloc_sq_we(alloc_sq_we),
      .fence_busy(fence_busy),
      .ord_valid(ord_valid),
      .ord_thread(ord_thread),
      .ord_rob(ord_rob),
      .s2_valid(s2_valid),
      .s2_lq(s2_lq),
      .s2_epoch(s2_epoch),
      .s2_half(s2_half),
      .s2_word(s2_word),
      .s2_mask(s2_mask),
      .s2_va(s2_va),
      .s2_size(s2_size),
      .s2_signed(s2_signed),
      .s2_split(s2_split),
      .s3_flt_valid(s3_flt_valid),
      .s3_flt_lq(s3_flt_lq),
      .s3_flt_epoch(s3_flt_epoch),
      .s3_flt_half(s3_flt_half),
      .s3_flt_idx(s3_flt_idx),
      .s4_valid(s4_valid),
      .s4_lq(s4_lq),
      .s4_epoch(s4_epoch),
      .s4_half(s4_half),
      .s4_exec(s4_exec),
      .s4_fwd_sq(s4_fwd_sq),
      .s4_fwd_rob(s4_fwd_rob),
      .s4_fwd_sb(s4_fwd_sb),
      .park_valid(park_valid),
      .park_lq(park_lq),
      .park_epoch(park_epoch),
      .park_reason(park_reason),
      .park_event(park_event),
      .wake_std_valid(wake_std_valid),
      .wake_std_thread(wake_std_thread),
      .wake_std_rob(wake_std_rob),
      .wake_drain_valid(wake_drain_valid),
      .wake_drain_thread(wake_drain_thread),
      .wake_drain_rob(wake_drain_rob),
      .wake_fill_valid(wake_fill_valid),
      .wake_fill_mshr(wake_fill_mshr),
      .rei_valid(rei_valid),
      .rei_ready(rei_ready),
      .rei_thread(rei_thread),
      .rei_lq(rei_lq),
      .rei_epoch(rei_epoch),
      .rei_rob(rei_rob),
      .rei_va(rei_va),
      .rei_size(rei_size),
      .rei_signed(rei_signed),
      .rei_split(rei_split),
      .cmt_valid(cmt_valid),
      .cmt_thread(cmt_thread),
      .cmt_rob(cmt_rob),
      .cmt_kind(cmt_kind),
      .kill_valid(port_kill_valid),
      .kill_rob(port_kill_rob),
      .viol_kill(port_viol_kill),
      .viol_rob(port_viol_rob),
      .flt_walk_ready(flt_walk_ready),
      .rm_thread(rm_thread),
      .rm_flt_valid(rm_flt_valid),
      .rm_flt_idx(rm_flt_idx),
      .lq_free(lq_free),
      .lq_epoch(lq_epoch),
      .lq_rob(lq_rob),
      .lq_flt_ins(lq_flt_ins),
      .scam_valid(scam_valid),
      .scam_thread(scam_thread),
      .scam_rob(scam_rob),
      .scam_word(scam_word),
      .scam_mask(scam_mask),
      .scam_hit(scam_hit),
      .scam_ld_rob(scam_ld_rob),
      .scam_ld_pc(scam_ld_pc),
      .lsnap_valid(lsnap_valid),
      .lsnap_thread(lsnap_thread),
      .lsnap_pipe_valid(lsnap_pipe_valid),
      .lsnap_pipe_lq(lsnap_pipe_lq),
      .lsnap_pipe_half(lsnap_pipe_half),
      .lcam_valid(lcam_valid),
      .lcam_hot(8'b1 << lcam_slot),
      .lcam_line(lcam_line),
      .lcam_hit(lcam_hit),
      .lcam_ld_rob(lcam_ld_rob),
      .lcam_ld_pc(lcam_ld_pc)
  );

  // NAMED LOADS
  // The searches give only the ROB id and PC of the load they name. The bench registers each
  // search's one-hot pick, and the thread of the line search's pick, as the results are
  // registered, and checks the entry they name. A pick that is not one-hot reads as -2.
  logic [N-1:0] scam_pick_q;
  logic [N-1:0] lcam_pick_q;
  logic lcam_thread;

  always @(posedge clk) begin
    scam_pick_q <= dut.u_scam.oldest_hot;
    lcam_pick_q <= dut.u_lcam.oldest_hot;
    lcam_thread <= |(dut.u_lcam.oldest_hot & dut.entry_thread);
  end

  function automatic int pick_index(input logic [N-1:0] pick);
    if ($countones(pick) != 1) return -2;
    for (int i = 0; i < N; i++) if (pick[i]) return i;
    return -2;
  endfunction

  int scam_lq;
  int lcam_lq;

  always_comb begin
    scam_lq = pick_index(scam_pick_q);
    lcam_lq = pick_index(lcam_pick_q);
  end

  // The allocation unit offers the age matrix its picks as one-hots, taken in lane order. Here
  // the k-th writing lane's entry is pick k.
  always_comb begin
    int taken;
    alloc_lq_pick = '0;
    alloc_lq_take = '0;
    taken = 0;
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane] && taken < 3) begin
      alloc_lq_pick[taken*N+alloc_lq[lane*IW+:IW]] = 1'b1;
      alloc_lq_take[taken] = 1'b1;
      taken++;
    end
  end

  always @(posedge clk)
    if (rst_n && $countones(alloc_lq_we) > 3) $error("more than three loads allocated in a cycle");

  // MODEL AND EXPECTATIONS
  lq_model m;
  int errors = 0;
  bit [7:0] next_rob[2];
  removal_t exp_rm[5];
  bit [N-1:0] exp_free;
  int exp_scam;
  entry_t exp_scam_entry;
  int exp_lcam;
  bit exp_lcam_thread;
  entry_t exp_lcam_entry;

  // Coverage of the interesting events
  int cover_scam_hit, cover_lcam_hit, cover_walk, cover_rei, cover_flush_lanes, cover_r9;
  int cover_rei_killed_pick;
  int cover_commit3, cover_park_wake_same, cover_park_wake_split, cover_flush;
  int cover_kill_both, cover_kill_both_commit, cover_kill_both_alloc, cover_kill_commit_same;
  int cover_kill_order[2];
  int cover_order_done, cover_order_kill, cover_order_snap, cover_order_full;
  int cover_slot_capture[8], cover_slot_search[8], cover_slot_hit[8];
  int cover_no_data_capture, cover_no_data_fix;
  logic [7:0] lsnap_valid_prev;

  task automatic fail(input string what);
    $error("%s", what);
    errors++;
  endtask

  // Line pool: a few lines, so that searches overlap.
  function automatic bit [36:0] pool_word();
    bit [33:0] line = 34'h0_1234_5000 + 34'($urandom_range(0, 5));
    return {line, 3'($urandom_range(0, 7))};
  endfunction

  function automatic bit [7:0] random_mask();
    bit [7:0] mask;
    do mask = 8'($urandom()); while (mask == 0);
    return mask;
  endfunction

  // IDLE INPUTS
  task automatic idle_inputs();
    alloc_thread = '0;
    alloc_kind = '0;
    alloc_aq = '0;
    alloc_rob = '0;
    alloc_pc = '0;
    alloc_lq_we = '0;
    alloc_lq = '0;
    alloc_sq_we = '0;
    ord_valid = 0;
    ord_thread = 0;
    ord_rob = 0;
    s2_valid = '0;
    s2_lq = '0;
    s2_epoch = '0;
    s2_half = '0;
    s2_word = '0;
    s2_mask = '0;
    s2_va = '0;
    s2_size = '0;
    s2_signed = '0;
    s2_split = '0;
    s3_flt_valid = '0;
    s3_flt_lq = '0;
    s3_flt_epoch = '0;
    s3_flt_half = '0;
    s3_flt_idx = '0;
    s4_valid = '0;
    s4_lq = '0;
    s4_epoch = '0;
    s4_half = '0;
    s4_exec = '0;
    s4_fwd_sq = '0;
    s4_fwd_sb = '0;
    s4_fwd_rob = '0;
    park_valid = '0;
    park_lq = '0;
    park_epoch = '0;
    park_reason = '0;
    park_event = '0;
    wake_std_valid = 0;
    wake_std_thread = 0;
    wake_std_rob = 0;
    wake_drain_valid = 0;
    wake_drain_thread = 0;
    wake_drain_rob = 0;
    wake_fill_valid = 0;
    wake_fill_mshr = 0;
    cmt_valid = '0;
    cmt_thread = '0;
    cmt_rob = '0;
    cmt_kind = '0;
    kill_valid = '0;
    kill_rob = '0;
    scam_valid = 0;
    scam_thread = 0;
    scam_rob = 0;
    scam_word = '0;
    scam_mask = '0;
    lsnap_valid = 0;
    lsnap_thread = 0;
    lsnap_pipe_valid = '0;
    lsnap_pipe_half = '0;
    lsnap_pipe_lq = '0;
    lcam_valid = 0;
    lcam_slot = 0;
    lcam_line = '0;
  endtask

  // CHECKS OF ONE CYCLE
  task automatic check_outputs();
    for (int i = 0; i < N; i++) begin
      if (lq_epoch[i] !== m.e[i].epoch) fail($sformatf("lq_epoch[%0d]", i));
      if (m.live(i) && lq_rob[i*8+:8] !== m.e[i].rob) fail($sformatf("lq_rob[%0d]", i));
      if (lq_flt_ins[i] !== m.e[i].flt_ins[0] || lq_flt_ins[N+i] !== m.e[i].flt_ins[1])
        fail($sformatf("lq_flt_ins of entry %0d", i));
    end
    if (lq_free !== exp_free) fail($sformatf("lq_free %h, model %h", lq_free, exp_free));
    // A removal lane is seen by the filter only through its half valids.
    for (int lane = 0; lane < 5; lane++) begin
      if (exp_rm[lane].valid && exp_rm[lane].flt_valid != 0 && rm_thread[lane] !== exp_rm[lane].thread)
        fail($sformatf("rm_thread[%0d]", lane));
      for (int h = 0; h < 2; h++) begin
        if (rm_flt_valid[lane*2+h] !== (exp_rm[lane].valid && exp_rm[lane].flt_valid[h]))
          fail($sformatf("rm_flt_valid[%0d][%0d] %b, model %b", lane, h, rm_flt_valid[lane*2+h],
                         exp_rm[lane].valid && exp_rm[lane].flt_valid[h]));
        else if (exp_rm[lane].flt_valid[h])
          for (int k = 0; k < 2; k++)
          if (rm_flt_idx[((lane*2+h)*2+k)*FIW+:FIW] !== FIW'(exp_rm[lane].flt_idx[h][k]))
            fail($sformatf("rm_flt_idx[%0d][%0d][%0d]", lane, h, k));
      end
    end
    if (scam_hit !== (exp_scam >= 0)) fail($sformatf("scam_hit %b, model lq %0d", scam_hit, exp_scam));
    else if (exp_scam >= 0 && (scam_lq !== exp_scam || scam_ld_rob !== exp_scam_entry.rob ||
                               scam_ld_pc !== exp_scam_entry.pc))
      fail($sformatf("scam result lq %0d rob %h, model lq %0d rob %h", scam_lq, scam_ld_rob,
                     exp_scam, exp_scam_entry.rob));
    if (lcam_hit !== (exp_lcam >= 0)) fail($sformatf("lcam_hit %b, model lq %0d", lcam_hit, exp_lcam));
    else if (exp_lcam >= 0 && (lcam_lq !== exp_lcam || lcam_ld_rob !== exp_lcam_entry.rob ||
                               lcam_ld_pc !== exp_lcam_entry.pc || lcam_thread !== exp_lcam_thread))
      fail($sformatf("lcam result lq %0d, model lq %0d", lcam_lq, exp_lcam));
    if (rei_valid !== m.rei_valid) fail($sformatf("rei_valid %b, model %b", rei_valid, m.rei_valid));
    else if (m.rei_valid && (rei_lq !== m.rei_lq || rei_thread !== m.rei_entry.thread ||
                             rei_epoch !== m.rei_entry.epoch || rei_rob !== m.rei_entry.rob ||
                             rei_va !== m.rei_entry.va || rei_size !== m.rei_entry.size ||
                             rei_signed !== m.rei_entry.sign || rei_split !== m.rei_entry.split))
      fail($sformatf("re-issue lq %0d, model %0d", rei_lq, m.rei_lq));
  endtask

  // MODEL STEP
  // Applies the inputs of this cycle to the model and predicts the registered outputs of the next.
  task automatic model_step();
    bit kill[] = new[N];
    bit pop[] = new[N];
    bit walk[] = new[N];
    bit take[] = new[N];
    bit lane_kill[4];
    events_t now;
    int removal;
    int ordinal[2];
    bit [36:0] sw[2];
    bit [7:0] smask[2];
    int walked;

    // Ordered completion, seen by a snapshot of the same cycle
    if (ord_valid && m.complete(ord_thread, ord_rob)) begin
      cover_order_done++;
      if (lsnap_valid != 0) cover_order_snap++;
    end

    // Store and line CAM on the state of this cycle
    for (int p = 0; p < 2; p++) begin
      sw[p] = scam_word[p*37+:37];
      smask[p] = scam_mask[p*8+:8];
    end
    exp_scam = scam_valid ? m.store_cam(scam_thread, scam_rob, sw, smask) : -1;
    if (exp_scam >= 0) begin
      exp_scam_entry = m.e[exp_scam];
      cover_scam_hit++;
    end
    exp_lcam = lcam_valid ? m.line_cam(lcam_slot, lcam_line) : -1;
    exp_lcam_thread = m.snap_thread[lcam_slot];
    if (lcam_valid) cover_slot_search[lcam_slot]++;
    if (exp_lcam >= 0) begin
      exp_lcam_entry = m.e[exp_lcam];
      cover_lcam_hit++;
      cover_slot_hit[lcam_slot]++;
    end

    // Flush kills, each thread by its own kill
    for (int i = 0; i < N; i++)
    kill[i] = m.live(i) && kill_valid[m.e[i].thread] &&
        at_or_after(m.e[i].rob, kill_rob[m.e[i].thread*8+:8]);
    for (int lane = 0; lane < 4; lane++) begin
      int t = alloc_thread[lane];
      lane_kill[lane] = alloc_lq_we[lane] && kill_valid[t] &&
          at_or_after(alloc_rob[lane*8+:8], kill_rob[t*8+:8]);
      if (lane_kill[lane]) cover_flush_lanes++;
    end
    if (kill_valid != 0) cover_flush++;
    if (kill_valid == 2'b11) begin
      bit killed0[] = new[N];
      bit killed1[] = new[N];
      int first0, first1;
      cover_kill_both++;
      if (cmt_valid != 0) cover_kill_both_commit++;
      if (alloc_lq_we != 0) cover_kill_both_alloc++;
      for (int i = 0; i < N; i++) begin
        killed0[i] = kill[i] && m.e[i].thread == 0;
        killed1[i] = kill[i] && m.e[i].thread == 1;
      end
      first0 = m.oldest(killed0);
      first1 = m.oldest(killed1);
      if (first0 >= 0 && first1 >= 0) cover_kill_order[m.e[first0].seq > m.e[first1].seq]++;
    end
    for (int lane = 0; lane < 4; lane++)
    if (cmt_valid[lane] && cmt_kind[lane*3+:3] == LK_KIND_LOAD && kill_valid[cmt_thread[lane]])
      cover_kill_commit_same++;

    // Commit pops from the ring heads
    foreach (exp_rm[lane]) exp_rm[lane] = '{default: 0};
    removal = 0;
    ordinal = '{0, 0};
    for (int lane = 0; lane < 4; lane++) begin
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] == LK_KIND_LOAD) begin
        int t = cmt_thread[lane];
        int entry = m.ring[t][ordinal[t]];
        ordinal[t]++;
        pop[entry] = 1;
        exp_rm[removal] = m.removal_of(entry);
        removal++;
      end
    end
    if (removal == 3) cover_commit3++;

    // Removal walk, two lowest removing entries
    walked = 0;
    for (int i = 0; i < N && walked < 2; i++) begin
      if (flt_walk_ready && m.e[i].state == REMOVING) begin
        walk[i] = 1;
        exp_rm[3+walked] = m.removal_of(i);
        walked++;
        cover_walk++;
      end
    end
    for (int i = 0; i < N; i++) exp_free[i] = pop[i] || walk[i];

    // Re-issue register
    // The oldest woken load is picked before the kill is known. A pick that the kill takes
    // leaves the register empty for a cycle.
    begin
      bit candidates[] = new[N];
      int pick;
      for (int i = 0; i < N; i++) candidates[i] = m.e[i].woken;
      pick = m.oldest(candidates);
      if (!m.rei_valid || rei_ready) begin
        m.rei_valid = pick >= 0 && !kill[pick];
        if (pick >= 0 && kill[pick]) cover_rei_killed_pick++;
        if (m.rei_valid) begin
          m.rei_lq = pick;
          m.rei_entry = m.e[pick];
          take[pick] = 1;
          cover_rei++;
        end
      end else if (kill[m.rei_lq]) m.rei_valid = 0;
    end

    // Snapshot capture, taken from the state of this cycle. A half whose stage 4 takes no data
    // in this cycle counts as not read in the slots captured now and in the previous cycle.
    begin
      bit no_data[2][];
      bit pv[4];
      int pl[4];
      bit ph[4];
      no_data[0] = new[N];
      no_data[1] = new[N];
      for (int p = 0; p < 2; p++)
      if (s4_valid[p] && !s4_exec[p] && s4_epoch[p] == m.e[s4_lq[p*IW+:IW]].epoch) begin
        // an upper half without data discards its load's lower half too
        no_data[s4_half[p]][s4_lq[p*IW+:IW]] = 1;
        no_data[0][s4_lq[p*IW+:IW]] = 1;
      end
      for (int k = 0; k < 4; k++) begin
        pv[k] = lsnap_pipe_valid[k];
        pl[k] = lsnap_pipe_lq[k*IW+:IW];
        ph[k] = lsnap_pipe_half[k];
      end
      for (int slot = 0; slot < 8; slot++) begin
        if (lsnap_valid[slot]) begin
          for (int k = 0; k < 4; k++)
          if (pv[k] && no_data[ph[k]][pl[k]] && m.live(pl[k]) &&
              m.e[pl[k]].thread == lsnap_thread[slot])
            cover_no_data_capture++;
          m.capture(slot, lsnap_thread[slot], pv, pl, ph, no_data);
          cover_slot_capture[slot]++;
        end else if (lsnap_valid_prev[slot]) begin
          cover_no_data_fix += m.correct(slot, no_data);
        end
      end
      lsnap_valid_prev = lsnap_valid;
    end

    // Entry updates of live entries
    now = '{wake_std_valid, wake_std_thread, wake_std_rob, wake_drain_valid, wake_drain_thread,
            wake_drain_rob, wake_fill_valid, wake_fill_mshr};
    begin
      entry_t prior[] = new[N];
      foreach (prior[i]) prior[i] = m.e[i];
      for (int i = 0; i < N; i++) begin
        if (m.e[i].state == RETURNING) m.e[i].state = FREE;
        if (pop[i] || walk[i]) m.e[i].state = RETURNING;
        if (kill[i]) m.e[i].state = REMOVING;
        if (kill[i] || pop[i]) begin
          m.e[i].parked = 0;
          m.e[i].woken = 0;
        end else begin
          int park_port = -1;
          for (int p = 0; p < 2; p++)
          if (park_valid[p] && park_lq[p*IW+:IW] == i && prior[i].state == LIVE &&
              park_epoch[p] == prior[i].epoch)
            park_port = p;
          if (park_port >= 0) begin
            bit w;
            bit split_w;
            m.e[i].reason = park_reason[park_port*3+:3];
            m.e[i].event_id = park_event[park_port*8+:8];
            // A split load parks two cycles after its lower half's stage 3.
            split_w = prior[i].split &&
                wakes(m.e[i].reason, m.e[i].event_id, prior[i].thread, m.before_previous);
            w = wakes(m.e[i].reason, m.e[i].event_id, prior[i].thread, now) ||
                wakes(m.e[i].reason, m.e[i].event_id, prior[i].thread, m.previous) || split_w;
            if (w) cover_park_wake_same++;
            if (split_w) cover_park_wake_split++;
            m.e[i].parked = !w;
            m.e[i].woken = w;
          end else if (prior[i].parked &&
                       wakes(prior[i].reason, prior[i].event_id, prior[i].thread, now)) begin
            m.e[i].parked = 0;
            m.e[i].woken  = 1;
          end else if (take[i]) m.e[i].woken = 0;
        end
        for (int p = 0; p < 2; p++) begin
          int h;
          if (s2_valid[p] && s2_lq[p*IW+:IW] == i && prior[i].state == LIVE &&
              s2_epoch[p] == prior[i].epoch) begin
            h = s2_half[p];
            m.e[i].word[h] = s2_word[p*37+:37];
            m.e[i].mask[h] = s2_mask[p*8+:8];
            m.e[i].s2_done[h] = 1;
            if (h == 0) begin
              m.e[i].va = s2_va[p*48+:48];
              m.e[i].size = s2_size[p*2+:2];
              m.e[i].sign = s2_signed[p];
              m.e[i].split = s2_split[p];
            end
          end
          if (s3_flt_valid[p] && s3_flt_lq[p*IW+:IW] == i && prior[i].state == LIVE &&
              s3_flt_epoch[p] == prior[i].epoch) begin
            h = s3_flt_half[p];
            m.e[i].flt_ins[h] = 1;
            m.e[i].flt_idx[h][0] = s3_flt_idx[p*HIW+:FIW];
            m.e[i].flt_idx[h][1] = s3_flt_idx[p*HIW+FIW+:FIW];
          end
          if (s4_valid[p] && s4_lq[p*IW+:IW] == i && prior[i].state == LIVE &&
              s4_epoch[p] == prior[i].epoch) begin
            h = s4_half[p];
            m.e[i].exec[h] = s4_exec[p];
            m.e[i].fwd_sq[h] = s4_fwd_sq[p];
            m.e[i].fwd_sb[h] = s4_fwd_sb[p];
            m.e[i].fwd_rob[h] = s4_fwd_rob[p*8+:8];
          end
        end
      end
    end
    m.before_previous = m.previous;
    m.previous = now;

    // Rings: pops, kills, then pushes
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < ordinal[t]; k++) void'(m.ring[t].pop_front());
      while (m.ring[t].size() > 0 && kill[m.ring[t][$]]) void'(m.ring[t].pop_back());
      for (int k = 0; k < m.ring[t].size(); k++)
      if (kill[m.ring[t][k]]) fail("model: flush kill not a ring suffix");
    end

    // Fences and acquires: kills, then the allocated ones in lane order
    for (int t = 0; t < 2; t++) if (kill_valid[t]) cover_order_kill += m.kill_orders(t, kill_rob[t*8+:8]);
    for (int lane = 0; lane < 4; lane++) begin
      int t = alloc_thread[lane];
      if (alloc_sq_we[lane] && orders_op(alloc_kind[lane*3+:3], alloc_aq[lane]) &&
          !(kill_valid[t] && at_or_after(alloc_rob[lane*8+:8], kill_rob[t*8+:8])))
        m.orders[t].push_back(alloc_rob[lane*8+:8]);
    end

    // Allocation
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_lq_we[lane]) begin
        int i = alloc_lq[lane*IW+:IW];
        int t = alloc_thread[lane];
        m.e[i].state = lane_kill[lane] ? REMOVING : LIVE;
        m.e[i].thread = t;
        m.e[i].rob = alloc_rob[lane*8+:8];
        m.e[i].pc = alloc_pc[lane*48+:48];
        m.e[i].epoch = !m.e[i].epoch;
        m.e[i].split = 0;
        m.e[i].exec = 0;
        m.e[i].fwd_sq = 0;
        m.e[i].fwd_sb = 0;
        m.e[i].flt_ins = 0;
        m.e[i].s2_done = 0;
        m.e[i].parked = 0;
        m.e[i].woken = 0;
        m.e[i].seq = m.next_seq++;
        m.clear_snapshots(i);
        if (!lane_kill[lane]) m.ring[t].push_back(i);
      end
    end
  endtask

  function automatic bit orders_op(bit [2:0] kind, bit aq);
    return kind == LK_KIND_FENCE ||
        (aq && (kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO));
  endfunction

  // ONE CYCLE
  // The store side holds fence_busy high at least while the LQ lists an incomplete op.
  task automatic step();
    #1;
    check_outputs();
    model_step();
    @(negedge clk);
    idle_inputs();
    fence_busy = {m.orders[1].size() != 0, m.orders[0].size() != 0};
  endtask

  // RANDOM STIMULUS
  int fence_rate;
  int order_rate;
  bit [7:0] rob_limit[2];

  // Oldest ROB id of the thread still in flight for the LQ: its oldest load or listed op
  function automatic bit [7:0] oldest_open(int t);
    bit [7:0] oldest = m.ring[t].size() > 0 ? m.e[m.ring[t][0]].rob : next_rob[t];
    if (m.orders[t].size() > 0 && 8'(next_rob[t] - m.orders[t][0]) > 8'(next_rob[t] - oldest))
      oldest = m.orders[t][0];
    return oldest;
  endfunction

  function automatic bit entry_busy(int i);
    return m.e[i].parked || m.e[i].woken || (m.rei_valid && m.rei_lq == i);
  endfunction

  function automatic int random_live(int tries = 8);
    for (int k = 0; k < tries; k++) begin
      int i = $urandom_range(0, N - 1);
      if (m.live(i)) return i;
    end
    return -1;
  endfunction

  // Caps and reservations as the allocation unit applies them, counting entries until their free.
  function automatic bit alloc_fits(int t);
    int held[2];
    int over;
    held = '{0, 0};
    for (int i = 0; i < N; i++) if (m.e[i].state != FREE) held[m.e[i].thread]++;
    for (int lane = 0; lane < 4; lane++) if (alloc_lq_we[lane]) held[alloc_thread[lane]]++;
    held[t]++;
    over = (held[0] > LK_LQ_RSV ? held[0] - LK_LQ_RSV : 0) +
        (held[1] > LK_LQ_RSV ? held[1] - LK_LQ_RSV : 0);
    return held[t] <= LK_LQ_CAP && over <= LK_LQ_SHARED;
  endfunction

  task automatic random_inputs(input int profile);
    bit used_entry[] = new[N];
    int loads_left;
    bit [1:0] killing;
    bit free_taken[] = new[N];
    int window;
    bit [7:0] oldest_rob;

    // Kills now and then, of one thread or of both in one cycle, each at its own point
    killing = 2'b00;
    if ($urandom_range(0, 99) < (profile == 2 ? 8 : 2)) killing = 2'($urandom_range(1, 3));
    for (int t = 0; t < 2; t++) begin
      int choice = $urandom_range(0, 3);
      bit [7:0] point;
      if (!killing[t]) continue;
      if (choice < 2 && m.ring[t].size() > 0)
        point = m.e[m.ring[t][$urandom_range(0, m.ring[t].size() - 1)]].rob;
      else if (choice == 2) point = next_rob[t] + 8'($urandom_range(0, 2));
      else if (m.ring[t].size() > 0) point = m.e[m.ring[t][0]].rob;
      else point = next_rob[t];
      kill_valid[t] = 1;
      kill_rob[t*8+:8] = point;
    end

    // Commits of heads that are not waiting, older than a same-thread kill
    begin
      int taken[2];
      int lanes_used = 0;
      taken = '{0, 0};
      for (int lane = 0; lane < 4; lane++) begin
        int t = $urandom_range(0, 1);
        int entry;
        if (lanes_used >= 3 || $urandom_range(0, 99) < 35) begin
          if ($urandom_range(0, 3) == 0) begin
            cmt_valid[lane] = 1;
            cmt_thread[lane] = t;
            cmt_kind[lane*3+:3] = LK_KIND_STORE;
            cmt_rob[lane*8+:8] = 8'hee;
          end
          continue;
        end
        if (taken[t] >= m.ring[t].size()) continue;
        entry = m.ring[t][taken[t]];
        if (entry_busy(entry)) continue;
        if (kill_valid[t] && at_or_after(m.e[entry].rob, kill_rob[t*8+:8])) continue;
        cmt_valid[lane] = 1;
        cmt_thread[lane] = t;
        cmt_kind[lane*3+:3] = LK_KIND_LOAD;
        cmt_rob[lane*8+:8] = m.e[entry].rob;
        taken[t]++;
        lanes_used++;
        used_entry[entry] = 1;
      end
    end

    // Allocation lanes
    loads_left = 3;
    for (int lane = 0; lane < 4; lane++) begin
      int t = $urandom_range(0, 1);
      int pick = -1;
      if ($urandom_range(0, 99) < (profile == 1 ? 10 : 45)) continue;
      oldest_rob = oldest_open(t);
      window = 8'(next_rob[t] - oldest_rob);
      if (window > 100) continue;
      if ($urandom_range(0, 4) == 0 || loads_left == 0) begin
        // A store-kind op takes a ROB id and may order later loads. The SQ takes one per cycle,
        // and a thread holds at most its SQ cap of them plus the one committed and incomplete.
        if (alloc_sq_we != 0) continue;
        alloc_thread[lane] = t;
        alloc_kind[lane*3+:3] = 3'($urandom_range(1, 5));
        alloc_aq[lane] = $urandom_range(0, 1);
        if (orders_op(alloc_kind[lane*3+:3], alloc_aq[lane]) &&
            m.orders[t].size() > LK_SQ_CAP) begin
          cover_order_full++;
          alloc_kind[lane*3+:3] = LK_KIND_STORE;
          alloc_aq[lane] = 0;
        end
        alloc_sq_we[lane] = 1;
        alloc_rob[lane*8+:8] = next_rob[t];
        next_rob[t]++;
        continue;
      end
      if (!alloc_fits(t)) continue;
      for (int k = 0; k < 16 && pick < 0; k++) begin
        int i = $urandom_range(0, N - 1);
        if (m.e[i].state == FREE && !free_taken[i]) pick = i;
      end
      if (pick < 0) continue;
      free_taken[pick] = 1;
      alloc_lq_we[lane] = 1;
      alloc_lq[lane*IW+:IW] = pick;
      alloc_thread[lane] = t;
      alloc_kind[lane*3+:3] = LK_KIND_LOAD;
      alloc_rob[lane*8+:8] = next_rob[t];
      alloc_pc[lane*48+:48] = {$urandom(), 16'($urandom())};
      next_rob[t]++;
      loads_left--;
    end
    for (int t = 0; t < 2; t++)
    if (kill_valid[t] && at_or_after(next_rob[t], kill_rob[t*8+:8])) next_rob[t] = kill_rob[t*8+:8];

    // Stage writes on distinct entries per port
    for (int p = 0; p < 2; p++) begin
      int i;
      if ($urandom_range(0, 99) < 60 && (i = random_live()) >= 0 && !used_entry[i]) begin
        bit half = m.e[i].split && $urandom_range(0, 1);
        s2_valid[p] = 1;
        s2_lq[p*IW+:IW] = i;
        s2_epoch[p] = $urandom_range(0, 19) == 0 ? !m.e[i].epoch : m.e[i].epoch;
        s2_half[p] = half;
        s2_word[p*37+:37] = pool_word();
        s2_mask[p*8+:8] = random_mask();
        s2_va[p*48+:48] = {$urandom(), 16'($urandom())};
        s2_size[p*2+:2] = $urandom_range(0, 3);
        s2_signed[p] = $urandom_range(0, 1);
        s2_split[p] = $urandom_range(0, 2) == 0;
        used_entry[i] = 1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      int i;
      if ($urandom_range(0, 99) < 40 && (i = random_live()) >= 0) begin
        int h = m.e[i].split ? $urandom_range(0, 1) : 0;
        if (!m.e[i].flt_ins[h] && !(s3_flt_valid[0] && s3_flt_lq[0+:IW] == i) &&
            !(cmt_valid != 0 && used_entry[i])) begin
          s3_flt_valid[p] = 1;
          s3_flt_lq[p*IW+:IW] = i;
          s3_flt_epoch[p] = m.e[i].epoch;
          s3_flt_half[p] = h;
          s3_flt_idx[p*HIW+:HIW] = HIW'({$urandom(), $urandom()});
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      int i;
      if ($urandom_range(0, 99) < 60 && (i = random_live()) >= 0) begin
        int h = m.e[i].split ? $urandom_range(0, 1) : 0;
        if (m.e[i].s2_done[h] && !(s4_valid[0] && s4_lq[0+:IW] == i)) begin
          int source = $urandom_range(0, 9);
          s4_valid[p] = 1;
          s4_lq[p*IW+:IW] = i;
          s4_epoch[p] = $urandom_range(0, 19) == 0 ? !m.e[i].epoch : m.e[i].epoch;
          s4_half[p] = h;
          s4_exec[p] = $urandom_range(0, 9) != 0;
          s4_fwd_sq[p] = source < 3;
          s4_fwd_sb[p] = source == 3;
          s4_fwd_rob[p*8+:8] = m.e[i].rob - 8'($urandom_range(1, 6));
        end
      end
    end

    // Parks and wakes
    for (int p = 0; p < 2; p++) begin
      int i;
      if ($urandom_range(0, 99) < 15 && (i = random_live()) >= 0 && !entry_busy(i) &&
          !used_entry[i] && m.e[i].s2_done[0] && !(park_valid[0] && park_lq[0+:IW] == i)) begin
        int kind = $urandom_range(0, 3);
        park_valid[p] = 1;
        park_lq[p*IW+:IW] = i;
        park_epoch[p] = m.e[i].epoch;
        park_reason[p*3+:3] = kind == 0 ? R_STDATA : kind == 1 ? R_PARTIAL :
            kind == 2 ? R_ATOMIC : R_MISS;
        park_event[p*8+:8] = kind == 3 ? 8'($urandom_range(0, 11)) :
            m.e[i].rob - 8'($urandom_range(1, 4));
      end
    end
    begin
      int i = random_live();
      if ($urandom_range(0, 99) < 25) begin
        wake_std_valid = 1;
        wake_std_thread = $urandom_range(0, 1);
        wake_std_rob = $urandom();
        if (i >= 0 && m.e[i].parked) begin
          wake_std_thread = m.e[i].thread;
          wake_std_rob = m.e[i].event_id;
        end
      end
      if ($urandom_range(0, 99) < 15) begin
        wake_drain_valid = 1;
        wake_drain_thread = $urandom_range(0, 1);
        wake_drain_rob = next_rob[wake_drain_thread] - 8'($urandom_range(0, 40));
      end
      if ($urandom_range(0, 99) < 15) begin
        wake_fill_valid = 1;
        wake_fill_mshr = $urandom_range(0, 11);
      end
    end
    rei_ready = $urandom_range(0, 99) < 60;
    flt_walk_ready = $urandom_range(0, 99) < 70;
    if ($urandom_range(0, 99) < fence_rate) fence_busy |= 2'($urandom());

    // Ordered completions in program order, and now and then that of an atomic without aq,
    // which orders nothing. A completed op is never killed.
    if ($urandom_range(0, 99) < order_rate) begin
      int t = $urandom_range(0, 1);
      if (m.orders[t].size() > 0 && $urandom_range(0, 7) != 0) begin
        if (!(kill_valid[t] && at_or_after(m.orders[t][0], kill_rob[t*8+:8]))) begin
          ord_valid = 1;
          ord_thread = t;
          ord_rob = m.orders[t][0];
        end
      end else begin
        bit listed = 0;
        bit [7:0] rob = next_rob[t] - 8'($urandom_range(1, 40));
        for (int k = 0; k < m.orders[t].size(); k++) if (m.orders[t][k] == rob) listed = 1;
        if (!listed) begin
          ord_valid = 1;
          ord_thread = t;
          ord_rob = rob;
        end
      end
    end

    // CAM searches
    if ($urandom_range(0, 99) < 50) begin
      int i = random_live();
      scam_valid = 1;
      scam_thread = $urandom_range(0, 1);
      scam_rob = next_rob[scam_thread] - 8'($urandom_range(0, 60));
      scam_word[0+:37] = pool_word();
      scam_mask[0+:8] = random_mask();
      if (i >= 0 && $urandom_range(0, 1)) begin
        int h = m.e[i].split ? $urandom_range(0, 1) : 0;
        scam_thread = m.e[i].thread;
        scam_rob = m.e[i].rob - 8'($urandom_range(1, 5));
        scam_word[0+:37] = m.e[i].word[h];
      end
      if ($urandom_range(0, 1)) begin
        scam_word[37+:37] = pool_word();
        scam_mask[8+:8] = random_mask();
      end
    end
    if ($urandom_range(0, 99) < 10) begin
      // Up to three slots in one cycle, each for either thread
      lsnap_valid = 0;
      repeat ($urandom_range(1, 3)) lsnap_valid[$urandom_range(0, 7)] = 1'b1;
      lsnap_thread = 8'($urandom_range(0, 255));
      for (int k = 0; k < 4; k++) begin
        int i = random_live();
        bit half = $urandom_range(0, 1);
        if (i >= 0 && $urandom_range(0, 2) == 0 && m.e[i].s2_done[half]) begin
          lsnap_pipe_valid[k] = 1;
          lsnap_pipe_lq[k*IW+:IW] = i;
          lsnap_pipe_half[k] = half;
        end
        // a stage 4 lane names the half on the pipe's stage 4 write, as the pipes do
        if (k >= 2 && s4_valid[k-2] && $urandom_range(0, 1) == 0) begin
          lsnap_pipe_valid[k] = 1;
          lsnap_pipe_lq[k*IW+:IW] = s4_lq[(k-2)*IW+:IW];
          lsnap_pipe_half[k] = s4_half[k-2];
        end
      end
    end
    if ($urandom_range(0, 99) < 30) begin
      lcam_valid = 1;
      lcam_slot = $urandom_range(0, 7);
      lcam_line = pool_word() >> 3;
    end
  endtask

  // RESET
  task automatic apply_reset();
    idle_inputs();
    rei_ready = 0;
    flt_walk_ready = 0;
    fence_busy = 0;
    rst_n = 0;
    repeat (2) @(negedge clk);
    m.reset();
    next_rob = '{8'h00, 8'h80};
    foreach (exp_rm[lane]) exp_rm[lane] = '{default: 0};
    exp_free = '0;
    exp_scam = -1;
    exp_lcam = -1;
    lsnap_valid_prev = 0;
    rst_n = 1;
  endtask

  // Empties the queue by killing both threads in one cycle and walking every removal.
  task automatic quiesce();
    for (int t = 0; t < 2; t++) begin
      if (m.ring[t].size() > 0 || m.orders[t].size() > 0) begin
        kill_valid[t] = 1;
        kill_rob[t*8+:8] = oldest_open(t);
        next_rob[t] = oldest_open(t);
      end
    end
    step();
    for (int k = 0; k < N + 4; k++) begin
      flt_walk_ready = 1;
      rei_ready = 1;
      step();
    end
    for (int i = 0; i < N; i++)
    if (m.e[i].state != FREE) fail("queue not empty after flushes and walk");
  endtask

  // DIRECTED: FORWARDED-FROM REUSE
  // S1 (rob 10) forwards to L (rob 12). S1 leaves the SQ and its index goes to a younger store,
  // which the LQ never sees. S2 (rob 11) then resolves onto L, which must be flagged.
  task automatic directed_forward_reuse();
    int entry = -1;
    quiesce();
    for (int i = 0; i < N && entry < 0; i++) if (m.e[i].state == FREE) entry = i;
    alloc_lq_we[0] = 1;
    alloc_lq[0+:IW] = entry;
    alloc_thread[0] = 0;
    alloc_kind[0+:3] = LK_KIND_LOAD;
    alloc_rob[0+:8] = next_rob[0] + 8'd2;
    alloc_pc[0+:48] = 48'h0000_0040_1000;
    step();
    s2_valid[0] = 1;
    s2_lq[0+:IW] = entry;
    s2_epoch[0] = m.e[entry].epoch;
    s2_word[0+:37] = 37'h0_2000_0010;
    s2_mask[0+:8] = 8'h0f;
    step();
    s4_valid[0] = 1;
    s4_lq[0+:IW] = entry;
    s4_epoch[0] = m.e[entry].epoch;
    s4_exec[0] = 1;
    s4_fwd_sq[0] = 1;
    s4_fwd_rob[0+:8] = next_rob[0];
    step();
    scam_valid = 1;
    scam_thread = 0;
    scam_rob = next_rob[0] + 8'd1;
    scam_word[0+:37] = 37'h0_2000_0010;
    scam_mask[0+:8] = 8'h01;
    step();
    if (!(scam_hit && scam_lq == entry)) fail("R9: store between source and load not flagged");
    else cover_r9++;
    scam_valid = 1;
    scam_thread = 0;
    scam_rob = next_rob[0];
    scam_word[0+:37] = 37'h0_2000_0010;
    scam_mask[0+:8] = 8'h01;
    step();
    if (scam_hit) fail("R9: the forwarding store itself flagged the load");
    step();
    kill_valid[0] = 1;
    kill_rob[0+:8] = next_rob[0];
    step();
    next_rob[0] = next_rob[0] + 8'd3;
    repeat (4) begin
      flt_walk_ready = 1;
      step();
    end
  endtask

  // DIRECTED: FLUSH ISOLATION
  // Both threads hold loads. A flush of thread 0 at its oldest load leaves thread 1 whole, which
  // then commits every load through the ring.
  task automatic directed_flush_isolation();
    int thread1_loads;
    for (int round = 0; round < 6; round++) begin
      int lane = 0;
      for (int i = 0; i < N && lane < 2; i++) begin
        if (m.e[i].state == FREE && alloc_fits(lane)) begin
          alloc_lq_we[lane] = 1;
          alloc_lq[lane*IW+:IW] = i;
          alloc_thread[lane] = lane[0];
          alloc_kind[lane*3+:3] = LK_KIND_LOAD;
          alloc_rob[lane*8+:8] = next_rob[lane];
          next_rob[lane]++;
          lane++;
        end
      end
      step();
    end
    thread1_loads = m.ring[1].size();
    if (m.ring[0].size() > 0) begin
      kill_valid[0] = 1;
      kill_rob[0+:8] = m.e[m.ring[0][0]].rob;
      next_rob[0] = m.e[m.ring[0][0]].rob;
      step();
    end
    if (m.ring[1].size() != thread1_loads) fail("flush of thread 0 changed thread 1");
    while (m.ring[1].size() > 0) begin
      int count = 0;
      for (int lane = 0; lane < 3 && count < m.ring[1].size(); lane++) begin
        if (entry_busy(m.ring[1][count])) break;
        cmt_valid[lane] = 1;
        cmt_thread[lane] = 1;
        cmt_kind[lane*3+:3] = LK_KIND_LOAD;
        cmt_rob[lane*8+:8] = m.e[m.ring[1][count]].rob;
        count++;
      end
      if (count == 0) begin
        rei_ready = 1;
        wake_fill_valid = 1;
        wake_fill_mshr = $urandom_range(0, 11);
      end
      flt_walk_ready = 1;
      step();
    end
  endtask

  // DIRECTED: KILLS OF BOTH THREADS
  // Loads of the two threads are allocated interleaved, so that every point of one ring lies
  // between points of the other. Both threads are then killed in one cycle, each at every point
  // of its ring, at the cycle's own lanes only, or not at all, together with a commit of each
  // head older than its kill and a new load of each thread. Then one more load per thread goes
  // to the rolled-back tails, and every surviving load commits through its ring.
  task automatic directed_kill_both();
    int per_thread = N >= 16 ? 4 : 3;
    for (int point0 = 0; point0 < 6; point0++) begin
      for (int point1 = 0; point1 < 6; point1++) begin
        int points[2] = '{point0, point1};
        int expected[2];
        int lane;
        if (point0 == 5 && point1 == 5) continue;
        quiesce();

        // Interleaved allocation, thread 0 first
        for (int k = 0; k < 2 * per_thread; k += 3) begin
          for (lane = 0; lane < 3 && k + lane < 2 * per_thread; lane++)
          put_load(lane, (k + lane) % 2);
          step();
        end
        insert_all();
        if (m.ring[0].size() != per_thread || m.ring[1].size() != per_thread)
          fail("kill_both: interleaved allocation did not fill both rings");

        // The kill cycle
        lane = 0;
        for (int t = 0; t < 2; t++) begin
          int size = m.ring[t].size();
          expected[t] = size;
          if (points[t] < 5) begin
            kill_valid[t] = 1;
            kill_rob[t*8+:8] = points[t] < size ? m.e[m.ring[t][points[t]]].rob : next_rob[t];
            if (points[t] < size) expected[t] = points[t];
          end
          if (points[t] > 0 && size > 0) begin
            cmt_valid[lane] = 1;
            cmt_thread[lane] = t;
            cmt_kind[lane*3+:3] = LK_KIND_LOAD;
            cmt_rob[lane*8+:8] = m.e[m.ring[t][0]].rob;
            expected[t]--;
            lane++;
          end
        end
        for (int t = 0; t < 2; t++) begin
          if (!put_load(lane, t)) continue;
          if (!kill_valid[t]) expected[t]++;
          lane++;
        end
        step();
        for (int t = 0; t < 2; t++)
        if (kill_valid[t] && at_or_after(next_rob[t], kill_rob[t*8+:8])) next_rob[t] = kill_rob[t*8+:8];
        if (m.ring[0].size() != expected[0] || m.ring[1].size() != expected[1])
          fail($sformatf("kill_both %0d %0d: rings hold %0d and %0d loads, expected %0d and %0d",
                         point0, point1, m.ring[0].size(), m.ring[1].size(), expected[0],
                         expected[1]));

        // New loads behind the rolled-back tails, then commit everything
        void'(put_load(0, 0));
        void'(put_load(1, 1));
        flt_walk_ready = 1;
        step();
        insert_all();
        while (m.ring[0].size() + m.ring[1].size() > 0) begin
          int taken[2] = '{0, 0};
          for (lane = 0; lane < 3; lane++) begin
            int t = (lane + point0) % 2;
            if (taken[t] >= m.ring[t].size()) t = 1 - t;
            if (taken[t] >= m.ring[t].size()) break;
            cmt_valid[lane] = 1;
            cmt_thread[lane] = t;
            cmt_kind[lane*3+:3] = LK_KIND_LOAD;
            cmt_rob[lane*8+:8] = m.e[m.ring[t][taken[t]]].rob;
            taken[t]++;
          end
          flt_walk_ready = 1;
          step();
        end
      end
    end
  endtask

  // Puts a load of the thread on the lane if an entry is free and the thread may take it.
  function automatic bit put_load(input int lane, input int t);
    for (int i = 0; i < N; i++) begin
      bit taken = 0;
      for (int k = 0; k < 4; k++) if (alloc_lq_we[k] && alloc_lq[k*IW+:IW] == i) taken = 1;
      if (m.e[i].state != FREE || taken) continue;
      if (!alloc_fits(t)) return 0;
      alloc_lq_we[lane] = 1;
      alloc_lq[lane*IW+:IW] = i;
      alloc_thread[lane] = t;
      alloc_kind[lane*3+:3] = LK_KIND_LOAD;
      alloc_rob[lane*8+:8] = next_rob[t];
      alloc_pc[lane*48+:48] = {$urandom(), 16'($urandom())};
      next_rob[t]++;
      return 1;
    end
    return 0;
  endfunction

  // Filter inserts for every live load, two per cycle, so that each removal lane names its load.
  task automatic insert_all();
    int pipe = 0;
    for (int i = 0; i < N; i++) begin
      if (!m.live(i) || m.e[i].flt_ins[0]) continue;
      s3_flt_valid[pipe] = 1;
      s3_flt_lq[pipe*IW+:IW] = i;
      s3_flt_epoch[pipe] = m.e[i].epoch;
      s3_flt_half[pipe] = 0;
      s3_flt_idx[pipe*HIW+:HIW] = HIW'({$urandom(), $urandom()});
      pipe++;
      if (pipe == 2) begin
        step();
        pipe = 0;
      end
    end
    if (pipe != 0) step();
  endtask

  // DIRECTED: OLDEST PARKED PICK
  // Three loads park on one MSHR and wake together; they must leave oldest first.
  task automatic directed_oldest_pick();
    int entries[3];
    for (int k = 0; k < 3; k++) begin
      entries[k] = -1;
      for (int i = N - 1; i >= 0 && entries[k] < 0; i--)
      if (m.e[i].state == FREE && !(alloc_lq_we != 0 && i inside {entries[0], entries[1]}))
        entries[k] = i;
      if (entries[k] < 0 || !alloc_fits(0)) begin
        idle_inputs();
        return;
      end
      alloc_lq_we[k] = 1;
      alloc_lq[k*IW+:IW] = entries[k];
      alloc_thread[k] = 0;
      alloc_kind[k*3+:3] = LK_KIND_LOAD;
      alloc_rob[k*8+:8] = next_rob[0];
      next_rob[0]++;
    end
    step();
    for (int k = 0; k < 3; k++) begin
      int p = k % 2;
      s2_valid[p] = 1;
      s2_lq[p*IW+:IW] = entries[k];
      s2_epoch[p] = m.e[entries[k]].epoch;
      s2_word[p*37+:37] = pool_word();
      s2_mask[p*8+:8] = 8'hff;
      s2_va[p*48+:48] = 48'h7f80_1040 + 48'(k * 8);
      s2_size[p*2+:2] = 2'd3;
      if (p == 1 || k == 2) step();
    end
    for (int k = 0; k < 2; k++) begin
      park_valid[k] = 1;
      park_lq[k*IW+:IW] = entries[2-k];
      park_epoch[k] = m.e[entries[2-k]].epoch;
      park_reason[k*3+:3] = R_MISS;
      park_event[k*8+:8] = 8'd9;
    end
    step();
    park_valid[0] = 1;
    park_lq[0+:IW] = entries[0];
    park_epoch[0] = m.e[entries[0]].epoch;
    park_reason[0+:3] = R_MISS;
    park_event[0+:8] = 8'd9;
    step();
    wake_fill_valid = 1;
    wake_fill_mshr = 4'd9;
    rei_ready = 1;
    step();
    for (int k = 0; k < 3; k++) begin
      rei_ready = 1;
      step();
      if (!(rei_valid && rei_lq == entries[k])) fail($sformatf("parked load %0d not picked in order", k));
    end
    rei_ready = 1;
    step();
  endtask

  // DIRECTED: PARK OF A SPLIT LOAD
  // A load parks in its stage 4 and its stage 3 judged the wait a cycle before, so the park takes
  // the events of both cycles. A split load parks at its upper half's stage 4, two cycles after
  // its lower half's stage 3, and takes the events of that cycle too. The event comes LEAD cycles
  // before the park, and the load must be re-issued exactly when the park takes it.
  int cover_split_case;

  // Thread 0's wake event of a park reason, for one cycle
  task automatic raise_event(input bit [2:0] reason, input bit [7:0] event_id);
    case (reason)
      R_MISS: begin
        wake_fill_valid = 1;
        wake_fill_mshr  = event_id[3:0];
      end
      R_STDATA: begin
        wake_std_valid = 1;
        wake_std_thread = 0;
        wake_std_rob = event_id;
      end
      default: begin
        wake_drain_valid = 1;
        wake_drain_thread = 0;
        wake_drain_rob = event_id;
      end
    endcase
  endtask

  task automatic park_case(input string name, input bit split, input bit [2:0] reason,
                           input int lead);
    int entry = -1;
    bit [7:0] rob;
    bit [7:0] event_id;
    bit woken = lead <= 1 || (split && lead == 2);
    bit seen = 0;
    string outcome;

    quiesce();
    for (int i = N - 1; i >= 0 && entry < 0; i--) if (m.e[i].state == FREE) entry = i;
    rob = next_rob[0];
    event_id = reason == R_MISS ? 8'd5 : rob - 8'd3;
    alloc_lq_we[0] = 1;
    alloc_lq[0+:IW] = entry;
    alloc_thread[0] = 0;
    alloc_kind[0+:3] = LK_KIND_LOAD;
    alloc_rob[0+:8] = rob;
    alloc_pc[0+:48] = 48'h0000_0040_3000;
    next_rob[0]++;
    step();

    // Stage 2 of each half, a 4-byte load at byte 7 of its doubleword when split
    for (int h = 0; h <= split; h++) begin
      s2_valid[0] = 1;
      s2_lq[0+:IW] = entry;
      s2_epoch[0] = m.e[entry].epoch;
      s2_half[0] = h;
      s2_word[0+:37] = 37'h0_3000_0007 + 37'(h);
      s2_mask[0+:8] = !split ? 8'h0f : h ? 8'h07 : 8'h80;
      s2_va[0+:48] = split ? 48'h7f80_303f : 48'h7f80_3038;
      s2_size[0+:2] = 2'd2;
      s2_split[0] = split;
      step();
    end

    for (int k = lead; k >= 0; k--) begin
      if (k == lead) begin
        raise_event(reason, event_id);
      end
      if (k == 0) begin
        park_valid[1] = 1;
        park_lq[IW+:IW] = entry;
        park_epoch[1] = m.e[entry].epoch;
        park_reason[3+:3] = reason;
        park_event[8+:8] = event_id;
      end
      step();
    end

    for (int k = 0; k < 6; k++) begin
      rei_ready = 1;
      step();
      if (rei_valid && rei_lq == entry) seen = 1;
    end
    outcome = seen ? "re-issued the load" : "left the load parked";
    if (seen != woken)
      fail($sformatf("%s: park %0d cycles after the event %s", name, lead, outcome));
    else if (split && lead == 2) cover_split_case++;

    // A load left parked still wakes on its next event.
    if (!seen) begin
      raise_event(reason, event_id);
      for (int k = 0; k < 4; k++) begin
        rei_ready = 1;
        step();
        if (rei_valid && rei_lq == entry) seen = 1;
      end
      if (!seen) fail($sformatf("%s: parked load not woken by a later event", name));
    end
  endtask

  task automatic directed_split_park();
    park_case("split miss, fill in the lower half's stage 3", 1, R_MISS, 2);
    park_case("split miss, fill in the lower half's stage 4", 1, R_MISS, 1);
    park_case("split miss, fill before the lower half's stage 3", 1, R_MISS, 3);
    park_case("whole miss, fill before its stage 3", 0, R_MISS, 2);
    park_case("whole miss, fill in its stage 3", 0, R_MISS, 1);
    park_case("split store data wait", 1, R_STDATA, 2);
    park_case("whole store data wait", 0, R_STDATA, 2);
    park_case("split partial wait", 1, R_PARTIAL, 2);
    park_case("split atomic wait", 1, R_ATOMIC, 2);
  endtask

  // DIRECTED: KILL AT THE RE-ISSUE PICK
  // A parked load woken by its fill is picked in the next cycle, in which a kill of its thread
  // covers it. The re-issue register stays empty for that cycle.
  task automatic directed_kill_at_pick();
    int entry = -1;
    bit [7:0] rob;
    quiesce();
    for (int i = N - 1; i >= 0 && entry < 0; i--) if (m.e[i].state == FREE) entry = i;
    rob = next_rob[0];
    alloc_lq_we[0] = 1;
    alloc_lq[0+:IW] = entry;
    alloc_thread[0] = 0;
    alloc_kind[0+:3] = LK_KIND_LOAD;
    alloc_rob[0+:8] = rob;
    alloc_pc[0+:48] = 48'h0000_0040_4000;
    next_rob[0]++;
    step();
    s2_valid[0] = 1;
    s2_lq[0+:IW] = entry;
    s2_epoch[0] = m.e[entry].epoch;
    s2_word[0+:37] = 37'h0_4000_0000;
    s2_mask[0+:8] = 8'hff;
    s2_va[0+:48] = 48'h7f80_4000;
    s2_size[0+:2] = 2'd3;
    step();
    park_valid[0] = 1;
    park_lq[0+:IW] = entry;
    park_epoch[0] = m.e[entry].epoch;
    park_reason[0+:3] = R_MISS;
    park_event[0+:8] = 8'd7;
    step();
    wake_fill_valid = 1;
    wake_fill_mshr  = 4'd7;
    step();
    kill_valid[0] = 1;
    kill_rob[0+:8] = rob;
    next_rob[0] = rob;
    rei_ready = 1;
    step();
    if (rei_valid) fail("kill at the re-issue pick: the register took the killed load");
    step();
  endtask

  // LINE SEARCH CASES
  // Each case replays, at the LQ ports, the cycles of one pipeline model case from the event to
  // the search. Lines are PA[39:6], so PA 0x8_0000_1000 is line 0x2_0000_0040.
  int case_entry[8];
  int cover_case_hit, cover_case_clear;

  localparam bit [33:0] LINE_1000 = 34'h2_0000_0040;
  localparam bit [33:0] LINE_2000 = 34'h2_0000_0080;
  localparam bit [33:0] LINE_3000 = 34'h2_0000_00c0;
  localparam bit [33:0] LINE_4000 = 34'h2_0000_0100;

  // Picks free entries from the top, so the picks differ from the random traffic's.
  task automatic pick_entries(input int count);
    int found = 0;
    for (int i = N - 1; i >= 0 && found < count; i--)
    if (m.e[i].state == FREE) begin
      case_entry[found] = i;
      found++;
    end
    if (found < count) fail("line search case: not enough free entries");
  endtask

  task automatic put_alloc(input int lane, input int load, input bit [7:0] rob);
    alloc_lq_we[lane] = 1;
    alloc_lq[lane*IW+:IW] = case_entry[load];
    alloc_thread[lane] = 0;
    alloc_kind[lane*3+:3] = LK_KIND_LOAD;
    alloc_rob[lane*8+:8] = rob;
    alloc_pc[lane*48+:48] = 48'h0000_0040_2000 + 48'(rob);
  endtask

  task automatic put_s2(input int pipe, input int load, input bit [33:0] line);
    s2_valid[pipe] = 1;
    s2_lq[pipe*IW+:IW] = case_entry[load];
    s2_epoch[pipe] = m.e[case_entry[load]].epoch;
    s2_half[pipe] = 0;
    s2_word[pipe*37+:37] = {line, 3'd0};
    s2_mask[pipe*8+:8] = 8'hff;
    s2_va[pipe*48+:48] = 48'({line, 6'd0});
    s2_size[pipe*2+:2] = 2'd3;
    s2_signed[pipe] = 0;
    s2_split[pipe] = 0;
  endtask

  task automatic put_s4(input int pipe, input int load, input bit executed);
    s4_valid[pipe] = 1;
    s4_lq[pipe*IW+:IW] = case_entry[load];
    s4_epoch[pipe] = m.e[case_entry[load]].epoch;
    s4_half[pipe] = 0;
    s4_exec[pipe] = executed;
  endtask

  task automatic put_snapshot(input int slot);
    lsnap_valid = 8'(1 << slot);
    lsnap_thread = 0;
  endtask

  // Names a load that is in stage 3, or in stage 4 with its executed bit not yet set.
  task automatic put_pipe_load(input int lane, input int load);
    lsnap_pipe_valid[lane] = 1;
    lsnap_pipe_lq[lane*IW+:IW] = case_entry[load];
    lsnap_pipe_half[lane] = 0;
  endtask

  task automatic put_search(input int slot, input bit [33:0] line);
    lcam_valid = 1;
    lcam_slot = 3'(slot);
    lcam_line = line;
  endtask

  task automatic put_order(input int lane, input bit [7:0] rob);
    alloc_sq_we[lane] = 1;
    alloc_thread[lane] = 0;
    alloc_kind[lane*3+:3] = LK_KIND_FENCE;
    alloc_rob[lane*8+:8] = rob;
  endtask

  task automatic put_complete(input bit [7:0] rob);
    ord_valid = 1;
    ord_thread = 0;
    ord_rob = rob;
  endtask

  task automatic put_commit(input int lane, input bit [7:0] rob);
    cmt_valid[lane] = 1;
    cmt_thread[lane] = 0;
    cmt_kind[lane*3+:3] = LK_KIND_LOAD;
    cmt_rob[lane*8+:8] = rob;
  endtask

  // Call after the step that carried the search. A load of -1 expects no hit.
  task automatic expect_search(input string name, input int load, input bit [7:0] rob);
    if (load < 0) begin
      if (lcam_hit) fail($sformatf("%s: search named lq %0d rob %h, expected none", name, lcam_lq,
                                   lcam_ld_rob));
      else cover_case_clear++;
    end else if (!(lcam_hit && lcam_lq == case_entry[load] && lcam_ld_rob == rob &&
                   lcam_thread == 1'b0))
      fail($sformatf("%s: search gave hit %b lq %0d rob %h, expected lq %0d rob %h", name,
                     lcam_hit, lcam_lq, lcam_ld_rob, case_entry[load], rob));
    else cover_case_hit++;
  endtask

  task automatic case_start(input int count);
    quiesce();
    pick_entries(count);
  endtask

  // Loads 0x1c to 0x21. Three older loads sit on lines 0x2000, 0x3000 and 0x4000, the fourth
  // and the youngest (lq 5) on 0x1000. Line 0x1000 is invalidated while lq 4 is in stage 2 and
  // lq 5 has read, after three other events filled the probe queue.
  task automatic case_probe_commit();
    case_start(6);
    for (int k = 0; k < 3; k++) put_alloc(k, k, 8'h1c + 8'(k));
    step();
    for (int k = 0; k < 3; k++) put_alloc(k, 3 + k, 8'h1f + 8'(k));
    step();
    put_s2(0, 0, LINE_2000);
    put_s2(1, 1, LINE_3000);
    step();
    put_s2(0, 2, LINE_4000);
    put_s2(1, 3, LINE_1000);
    step();
    step();
    put_s4(0, 0, 1);
    put_s4(1, 1, 1);
    step();
    put_s4(0, 2, 1);
    put_s4(1, 3, 1);
    step();
    step();
    // 61: lq 5 in stage 2, invalidation of 0x2000
    put_s2(0, 5, LINE_1000);
    put_snapshot(0);
    step();
    // 62: lq 5 in stage 3, invalidation of 0x3000
    put_snapshot(1);
    put_pipe_load(0, 5);
    step();
    // 63: lq 5 in stage 4, invalidation of 0x4000
    put_s4(0, 5, 1);
    put_snapshot(2);
    put_pipe_load(2, 5);
    step();
    // 64: lq 4 in stage 2, invalidation of 0x1000
    put_s2(1, 4, LINE_1000);
    put_snapshot(3);
    step();
    // 65: lq 4 replays on the pending search
    put_search(0, LINE_2000);
    step();
    expect_search("probe_commit 0x2000", -1, 0);
    put_s4(1, 4, 0);
    put_search(1, LINE_3000);
    for (int k = 0; k < 3; k++) put_commit(k, 8'h1c + 8'(k));
    step();
    expect_search("probe_commit 0x3000", -1, 0);
    put_search(2, LINE_4000);
    step();
    expect_search("probe_commit 0x4000", -1, 0);
    put_search(3, LINE_1000);
    step();
    expect_search("probe_commit 0x1000", 5, 8'h21);
    step();
  endtask

  // Load 0x1f has read line 0x1000. A sibling write to the line lands while 0x21 is in stage 4
  // and 0x20 in stage 1. The search runs in the next cycle, before 0x20 has its PA.
  task automatic case_probe_commit_backward();
    case_start(3);
    put_alloc(0, 0, 8'h1f);
    step();
    put_s2(0, 0, LINE_1000);
    step();
    step();
    put_s4(0, 0, 1);
    step();
    put_alloc(0, 1, 8'h20);
    put_alloc(1, 2, 8'h21);
    step();
    step();
    // 38: lq 2 in stage 2
    put_s2(0, 2, LINE_1000);
    step();
    step();
    // 40: lq 2 in stage 4, lq 1 in stage 1, the write
    put_s4(0, 2, 1);
    put_pipe_load(2, 2);
    put_snapshot(0);
    step();
    // 41: lq 1 in stage 2, search
    put_s2(1, 1, LINE_1000);
    put_search(0, LINE_1000);
    step();
    expect_search("probe_commit_backward", 2, 8'h21);
    step();
    put_s4(1, 1, 0);
    step();
    put_commit(0, 8'h1f);
    step();
  endtask

  // As above, but the write lands one cycle later, with 0x20 in stage 2. That load has not
  // read, and the search runs once its PA is in the entry.
  task automatic case_probe_stage2();
    case_start(3);
    put_alloc(0, 0, 8'h1f);
    step();
    put_s2(0, 0, LINE_1000);
    step();
    step();
    put_s4(0, 0, 1);
    step();
    put_alloc(0, 1, 8'h20);
    put_alloc(1, 2, 8'h21);
    step();
    step();
    put_s2(0, 2, LINE_1000);
    step();
    step();
    put_s4(0, 2, 1);
    step();
    // 41: lq 1 in stage 2, the write
    put_s2(1, 1, LINE_1000);
    put_snapshot(1);
    step();
    step();
    // 43: lq 1 replays, search
    put_s4(1, 1, 0);
    put_search(1, LINE_1000);
    step();
    expect_search("probe_stage2", 2, 8'h21);
    step();
  endtask

  // Loads 0x1d to 0x21. 0x21 reads line 0x1000 and is named nowhere, because the only older load
  // that had not read (0x20) is on line 0x2000.
  task automatic case_probe_other_line();
    case_start(5);
    for (int k = 0; k < 3; k++) put_alloc(k, k, 8'h1d + 8'(k));
    step();
    put_alloc(0, 3, 8'h20);
    put_alloc(1, 4, 8'h21);
    put_s2(0, 0, LINE_2000);
    put_s2(1, 1, LINE_3000);
    step();
    put_s2(0, 2, LINE_1000);
    step();
    put_s4(0, 0, 1);
    put_s4(1, 1, 1);
    step();
    put_s4(0, 2, 1);
    step();
    // 61: lq 4 in stage 2, invalidation of 0x3000
    put_s2(0, 4, LINE_1000);
    put_snapshot(2);
    step();
    // 62: lq 4 in stage 3, lq 3 in stage 1, search of 0x3000 with lq 3 not yet addressed
    put_search(2, LINE_3000);
    step();
    expect_search("probe_other_line 0x3000", -1, 0);
    // 63: lq 4 in stage 4, lq 3 in stage 2, invalidation of 0x1000
    put_s4(0, 4, 1);
    put_s2(1, 3, LINE_2000);
    put_pipe_load(2, 4);
    put_snapshot(3);
    step();
    // 64
    put_search(3, LINE_1000);
    step();
    expect_search("probe_other_line 0x1000", -1, 0);
    put_s4(1, 3, 1);
    step();
    for (int k = 0; k < 3; k++) put_commit(k, 8'h1d + 8'(k));
    step();
    put_commit(0, 8'h20);
    put_commit(1, 8'h21);
    step();
  endtask

  // The older load is in stage 3 at the event, so both loads read the old data and nothing is
  // named. A younger load that has read is named only through its own fence ordering.
  task automatic case_stage3_read();
    case_start(3);
    put_alloc(0, 0, 8'h30);
    put_alloc(1, 1, 8'h31);
    step();
    put_s2(0, 1, LINE_4000);
    step();
    step();
    put_s4(0, 1, 1);
    put_s2(1, 0, LINE_4000);
    step();
    // lq 0 in stage 3 at the invalidation
    put_pipe_load(1, 0);
    put_snapshot(0);
    step();
    put_s4(1, 0, 1);
    put_search(0, LINE_4000);
    step();
    expect_search("stage3_read", -1, 0);

    // A fence (0x32) orders the load 0x33 and completes after the event, so the search names
    // the load.
    put_order(0, 8'h32);
    put_alloc(1, 2, 8'h33);
    step();
    put_s2(0, 2, LINE_4000);
    step();
    step();
    put_s4(0, 2, 1);
    step();
    put_snapshot(1);
    step();
    step();
    put_complete(8'h32);
    step();
    put_search(1, LINE_4000);
    step();
    expect_search("fence ordered", 2, 8'h33);
    step();
  endtask

  // Load 0x51 has read line 0x4000 when a sibling write lands with the older load 0x50 of the
  // same line in stage 3. 0x50 takes no data in its stage 4 one cycle later, with a second event
  // on the line, so it reads the new data after both events and 0x51 is named by both searches.
  task automatic case_replay_in_event();
    case_start(2);
    put_alloc(0, 0, 8'h50);
    put_alloc(1, 1, 8'h51);
    step();
    put_s2(0, 1, LINE_4000);
    step();
    step();
    put_s4(0, 1, 1);
    step();
    put_s2(1, 0, LINE_4000);
    step();
    // lq 0 in stage 3 of pipe 1, first event
    put_pipe_load(1, 0);
    put_snapshot(4);
    step();
    // lq 0 in stage 4 without data, second event
    put_s4(1, 0, 0);
    put_pipe_load(3, 0);
    put_snapshot(5);
    step();
    put_search(4, LINE_4000);
    step();
    expect_search("replay_in_event stage 3", 1, 8'h51);
    put_search(5, LINE_4000);
    step();
    expect_search("replay_in_event stage 4", 1, 8'h51);
    step();
  endtask

  // As above, but 0x54 takes its data in stage 4, so it read the old data in stage 3 at the
  // first event. Neither search names 0x55.
  task automatic case_read_in_event();
    case_start(2);
    put_alloc(0, 0, 8'h54);
    put_alloc(1, 1, 8'h55);
    step();
    put_s2(0, 1, LINE_4000);
    step();
    step();
    put_s4(0, 1, 1);
    step();
    put_s2(0, 0, LINE_4000);
    step();
    put_pipe_load(0, 0);
    put_snapshot(6);
    step();
    put_s4(0, 0, 1);
    put_pipe_load(2, 0);
    put_snapshot(7);
    step();
    put_search(6, LINE_4000);
    step();
    expect_search("read_in_event stage 3", -1, 0);
    put_search(7, LINE_4000);
    step();
    expect_search("read_in_event stage 4", -1, 0);
    put_commit(0, 8'h54);
    put_commit(1, 8'h55);
    step();
  endtask

  // Eight snapshots held at once. Three loads per thread sit on line 0x2000 and
  // the youngest two of each thread read one by one between the captures, so the
  // slots, written in the order 5 2 7 0 3 6 1 4 and up to three in a cycle,
  // each name a known load or none. Every slot is then searched on the line, in
  // another order, and four of them also on a line no load is on.
  task automatic case_all_slots();
    int slot_load[8] = '{5, 1, -1, 2, 4, -1, 5, 2};  // case load named by each slot, -1 none
    bit [7:0] slot_rob[8] = '{8'h62, 8'h41, 8'h00, 8'h42, 8'h61, 8'h00, 8'h62, 8'h42};
    int search_order[8] = '{4, 1, 6, 3, 0, 7, 2, 5};

    case_start(6);
    for (int k = 0; k < 3; k++) begin
      put_alloc(k, k, 8'h40 + 8'(k));
      alloc_thread[k] = 0;
    end
    step();
    for (int k = 0; k < 3; k++) begin
      put_alloc(k, 3 + k, 8'h60 + 8'(k));
      alloc_thread[k] = 1;
    end
    step();
    for (int k = 0; k < 6; k += 2) begin
      put_s2(0, k, LINE_2000);
      put_s2(1, k + 1, LINE_2000);
      step();
    end
    step();

    // nothing read: slot 5 of thread 0 and slot 2 of thread 1
    lsnap_valid = 8'b0010_0100;
    lsnap_thread = 8'b0000_0100;
    step();
    put_s4(0, 2, 1);
    step();
    // thread 0 has read 0x42
    lsnap_valid = 8'b1000_0000;
    lsnap_thread = 8'b0000_0000;
    step();
    put_s4(1, 5, 1);
    step();
    // thread 1 has read 0x62: slots 0 and 6 of thread 1 and slot 3 of thread 0
    lsnap_valid = 8'b0100_1001;
    lsnap_thread = 8'b0100_0001;
    step();
    put_s4(0, 1, 1);
    put_s4(1, 4, 1);
    step();
    // 0x41 and 0x61 have read too
    lsnap_valid = 8'b0001_0010;
    lsnap_thread = 8'b0001_0000;
    step();
    step();

    foreach (search_order[i]) begin
      int slot = search_order[i];
      put_search(slot, LINE_2000);
      step();
      expect_slot_search($sformatf("all_slots slot %0d", slot), slot, slot_load[slot], slot_rob[slot]);
    end
    for (int slot = 0; slot < 8; slot += 2) begin
      put_search(slot, LINE_3000);
      step();
      expect_slot_search($sformatf("all_slots slot %0d other line", slot), slot, -1, 0);
    end
    step();
  endtask

  // As expect_search, for a load of either thread. The slot's thread is the one
  // named on a hit.
  task automatic expect_slot_search(input string name, input int slot, input int load, input bit [7:0] rob);
    if (load < 0) begin
      if (lcam_hit) fail($sformatf("%s: search named lq %0d rob %h, expected none", name, lcam_lq, lcam_ld_rob));
      else cover_case_clear++;
    end else if (!(lcam_hit && lcam_lq == case_entry[load] && lcam_ld_rob == rob &&
                   lcam_thread == m.snap_thread[slot]))
      fail($sformatf("%s: search gave hit %b lq %0d rob %h thread %0d, expected lq %0d rob %h", name, lcam_hit,
                     lcam_lq, lcam_ld_rob, lcam_thread, case_entry[load], rob));
    else cover_case_hit++;
  endtask

  // Split load 0x58 has its lower half on line 0x1000 and its upper half on the next line. Its
  // lower half takes its data and its upper half does not, so the load is issued again and
  // only its lower half's executed bit is left. Load 0x59 has read line 0x1000. At a later
  // event on that line 0x58 has not read, and the search names 0x59.
  task automatic case_split_replay();
    case_start(2);
    put_alloc(0, 0, 8'h58);
    put_alloc(1, 1, 8'h59);
    step();
    put_s2(0, 1, LINE_1000);
    step();
    step();
    put_s4(0, 1, 1);
    step();
    put_s2(1, 0, LINE_1000);
    s2_word[37+:37] = {LINE_1000, 3'd7};
    s2_split[1] = 1;
    step();
    put_s2(1, 0, 34'(LINE_1000 + 1));
    s2_half[1] = 1;
    s2_split[1] = 1;
    step();
    put_s4(1, 0, 1);
    step();
    put_s4(1, 0, 0);
    s4_half[1] = 1;
    step();
    step();
    put_snapshot(3);
    step();
    step();
    put_search(3, LINE_1000);
    step();
    expect_search("split_replay", 1, 8'h59);
    step();
  endtask

  // Fence 0x40, load 0x41 on line 0x4000, fence 0x42. The load is ordered only until 0x40
  // completes, whatever 0x42 does.
  task automatic case_fence_between();
    case_start(1);
    put_order(0, 8'h40);
    put_alloc(1, 0, 8'h41);
    step();
    put_order(0, 8'h42);
    put_s2(0, 0, LINE_4000);
    step();
    step();
    put_s4(0, 0, 1);
    step();
    put_snapshot(0);
    step();
    put_search(0, LINE_4000);
    step();
    expect_search("fence_between, both fences incomplete", 0, 8'h41);
    put_complete(8'h40);
    step();
    step();
    put_snapshot(1);
    step();
    put_search(1, LINE_4000);
    step();
    expect_search("fence_between, older fence complete", -1, 0);
    put_complete(8'h42);
    step();
    put_commit(0, 8'h41);
    step();
  endtask

  // Fence 0x50 and load 0x51, then a fence in every cycle from 0x52 on, which keeps the
  // thread's fences busy throughout. 0x50 completes in the cycle of the event of slot 1, so only
  // the event of slot 0, one cycle earlier, finds the load ordered. A later load (0x58) is
  // ordered by the fences before it, and a kill of the youngest fences leaves it ordered by the
  // older ones.
  task automatic case_fence_stream();
    bit [7:0] rob;
    case_start(2);
    put_order(0, 8'h50);
    put_alloc(1, 0, 8'h51);
    step();
    put_order(0, 8'h52);
    put_s2(0, 0, LINE_4000);
    step();
    put_order(0, 8'h53);
    step();
    put_order(0, 8'h54);
    put_s4(0, 0, 1);
    step();
    put_order(0, 8'h55);
    put_snapshot(0);
    step();
    put_order(0, 8'h56);
    put_snapshot(1);
    put_complete(8'h50);
    step();
    put_order(0, 8'h57);
    put_search(1, LINE_4000);
    step();
    expect_search("fence_stream, completion in the event cycle", -1, 0);
    put_alloc(0, 1, 8'h58);
    put_search(0, LINE_4000);
    step();
    expect_search("fence_stream, completion after the event cycle", 0, 8'h51);
    put_order(0, 8'h59);
    put_s2(0, 1, LINE_4000);
    step();
    put_order(0, 8'h5a);
    step();
    put_s4(0, 1, 1);
    step();
    put_snapshot(2);
    step();
    put_search(2, LINE_4000);
    step();
    expect_search("fence_stream, younger load ordered", 1, 8'h58);

    // Kill from 0x59: 0x52 to 0x57 still order 0x58.
    kill_valid[0] = 1;
    kill_rob[0+:8] = 8'h59;
    next_rob[0] = 8'h59;
    step();
    rob = 8'h52;
    for (int k = 0; k < 6; k++) begin
      put_snapshot(3);
      step();
      put_search(3, LINE_4000);
      step();
      expect_search("fence_stream, after the kill", 1, 8'h58);
      put_complete(rob);
      rob++;
      step();
    end
    put_snapshot(3);
    step();
    put_search(3, LINE_4000);
    step();
    expect_search("fence_stream, every older fence complete", -1, 0);
    put_commit(0, 8'h51);
    put_commit(1, 8'h58);
    step();
  endtask

  // Every slot of the thread's list in use: a fence in each of LK_SQ_CAP + 1 cycles from 0x61,
  // then a load that all of them order, named until the last one completes.
  task automatic case_fence_full();
    bit [7:0] last = 8'h61 + 8'(LK_SQ_CAP);
    case_start(1);
    for (int k = 0; k <= LK_SQ_CAP; k++) begin
      put_order(0, 8'h61 + 8'(k));
      if (k == LK_SQ_CAP) put_alloc(1, 0, last + 8'd1);
      step();
    end
    cover_order_full += m.orders[0].size() == LK_SQ_CAP + 1;
    put_s2(0, 0, LINE_4000);
    step();
    step();
    put_s4(0, 0, 1);
    step();
    for (int k = 0; k <= LK_SQ_CAP; k++) begin
      put_snapshot(0);
      step();
      put_search(0, LINE_4000);
      step();
      expect_search("fence_full", 0, last + 8'd1);
      put_complete(8'h61 + 8'(k));
      step();
    end
    put_snapshot(0);
    step();
    put_search(0, LINE_4000);
    step();
    expect_search("fence_full, every fence complete", -1, 0);
    put_commit(0, last + 8'd1);
    step();
  endtask

  // MAIN
  initial begin
    m = new(N, LK_LQ_CAP);
    fence_rate = 5;
    order_rate = 20;
    apply_reset();
    @(negedge clk);
    idle_inputs();

    directed_forward_reuse();
    directed_oldest_pick();
    directed_flush_isolation();
    directed_kill_both();
    case_probe_commit();
    case_probe_commit_backward();
    case_probe_stage2();
    case_probe_other_line();
    case_stage3_read();
    case_replay_in_event();
    case_read_in_event();
    case_split_replay();
    case_all_slots();
    case_fence_between();
    case_fence_stream();
    case_fence_full();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int profile;
      profile = (cycle / 500) % 3;  // 0 mixed, 1 drain, 2 flush heavy

      // Reset in mid-traffic, then traffic in the first cycle after it.
      if (cycle == CYCLES / 2) apply_reset();
      random_inputs(profile);
      step();
    end

    directed_forward_reuse();
    case_probe_commit();
    case_probe_other_line();
    case_fence_stream();
    directed_split_park();
    directed_kill_at_pick();

    $display("scam %0d lcam %0d walk %0d rei %0d flush %0d lanes %0d r9 %0d commit3 %0d same %0d",
             cover_scam_hit, cover_lcam_hit, cover_walk, cover_rei, cover_flush,
             cover_flush_lanes, cover_r9, cover_commit3, cover_park_wake_same);
    $display("split parks woken by an event of the cycle before last: %0d random, %0d directed",
             cover_park_wake_split, cover_split_case);
    $display("kills of both threads %0d: with commits %0d, with allocations %0d, thread 0 older %0d, thread 1 older %0d; commits beside their own thread's kill %0d",
             cover_kill_both, cover_kill_both_commit, cover_kill_both_alloc, cover_kill_order[0],
             cover_kill_order[1], cover_kill_commit_same);
    $display("line search cases: %0d named, %0d clear", cover_case_hit, cover_case_clear);
    $display("re-issue picks taken by the kill of their cycle: %0d", cover_rei_killed_pick);
    $display("halves without data: %0d left out at capture, %0d moved a cycle later",
             cover_no_data_capture, cover_no_data_fix);
    for (int slot = 0; slot < 8; slot++) begin
      $display("slot %0d: %0d captures, %0d searches, %0d hits", slot, cover_slot_capture[slot],
               cover_slot_search[slot], cover_slot_hit[slot]);
      if (cover_slot_capture[slot] == 0 || cover_slot_search[slot] == 0 || cover_slot_hit[slot] == 0)
        fail($sformatf("snapshot slot %0d was never captured, searched and hit", slot));
    end
    if (cover_no_data_capture == 0 || cover_no_data_fix == 0)
      fail("no half without data was taken out of a snapshot");
    $display("fences and acquires: %0d completed (%0d in a snapshot cycle), %0d killed, %0d full lists",
             cover_order_done, cover_order_snap, cover_order_kill, cover_order_full);
    if (cover_scam_hit == 0 || cover_lcam_hit == 0 || cover_walk == 0 || cover_rei == 0 ||
        cover_flush_lanes == 0 || cover_r9 < 2 || cover_commit3 == 0 || cover_park_wake_same == 0 ||
        cover_case_hit == 0 || cover_case_clear == 0 || cover_kill_both_commit == 0 ||
        cover_kill_both_alloc == 0 || cover_kill_order[0] == 0 || cover_kill_order[1] == 0 ||
        cover_kill_commit_same == 0 || cover_order_done == 0 || cover_order_kill == 0 ||
        cover_order_snap == 0 || cover_rei_killed_pick == 0 || cover_park_wake_split == 0 ||
        cover_split_case != 4) begin
      fail("an interesting case was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * (CYCLES + 2000 + 40 * (N + 24)) * 2);
    $fatal(1, "watchdog expired");
  end

endmodule

module lk_cov #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_thread,
    alloc_kind,
    alloc_ready,
    alloc_lq_count,
    alloc_sq_count,
    dc_mshr_count,
    wb_valid,
    wb_outcome,
    wb_reason,
    wb_cause,
    stc_valid,
    stc_except,
    stc_cause,
    dc_ld_valid_s2,
    dc_ld_pa_s2,
    sta_s2_valid,
    sta_s2_half,
    tlb_pa_s2,
    arb_urgent,
    dis_flt_mode,
    needless,
    dis_viol_valid,
    dis_viol_store,
    viol_valid,
    viol_thread,
    viol_rob,
    flush_valid,
    flush_thread,
    flush_rob,
    dc_sb_lev_valid,
    dc_sb_lev_inv,
    dc_sb_lev_line,
    sb_lev_valid,
    dis_probe_busy,
    dis_lev_ready,
    dis_sb_ready,
    sb_write_waiting,
    rpl_entry_valid,
    rpl_entry_thread,
    rpl_waits_full,
    alloc_thr_active,
    rpl_wake,
    mshr_merge,
    l2_req_valid,
    l2_req_ready,
    l2_req_opcode,
    l2_req_id,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_id,
    snp_valid,
    snp_ready,
    snp_line,
    snp_opcode,
    wbuf_busy,
    wbuf_line,
    wbuf_held,
    sb_dc_lock_valid,
    sb_dc_lock_line,
    sb_valid,
    sb_thread,
    sb_older,
    sb_epoch,
    sb_merge_a,
    sb_merge_b,
    tlb_valid,
    tlb_thread,
    walk_stale,
    ptw_rsp_valid,
    ptw_rsp_thread,
    tlb_fault_held,
    sfence_valid,
    sfence_va_valid,
    sfence_asid_valid
);
  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int ARB_SOURCES = 5;

  input logic clk;
  input logic rst_n;

  input logic [LK_ALLOC_LANES-1:0] alloc_valid;
  input logic [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  input logic [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  input logic [LK_THREADS-1:0] alloc_ready;
  input logic [LK_THREADS*LK_LQ_CNT_W-1:0] alloc_lq_count;
  input logic [LK_THREADS*LK_SQ_CNT_W-1:0] alloc_sq_count;
  input logic [LK_THREADS*LK_MSHR_IDX_W-1:0] dc_mshr_count;

  input logic [LK_LD_PIPES-1:0] wb_valid;
  input logic [LK_LD_PIPES*LK_OUTCOME_W-1:0] wb_outcome;
  input logic [LK_LD_PIPES*LK_REASON_W-1:0] wb_reason;
  input logic [LK_LD_PIPES*LK_CAUSE_W-1:0] wb_cause;
  input logic stc_valid;
  input logic stc_except;
  input logic [LK_CAUSE_W-1:0] stc_cause;

  input logic [LK_LD_PIPES-1:0] dc_ld_valid_s2;
  input logic [LK_LD_PIPES*LK_PA_W-1:0] dc_ld_pa_s2;
  input logic sta_s2_valid;
  input logic sta_s2_half;
  input logic [LK_TLB_PORTS*LK_PA_W-1:0] tlb_pa_s2;
  input logic [ARB_SOURCES-1:0] arb_urgent;

  input logic [LK_THREADS-1:0] dis_flt_mode;
  input logic needless;
  input logic dis_viol_valid;
  input logic dis_viol_store;
  input logic viol_valid;
  input logic [LK_TID_W-1:0] viol_thread;
  input logic [LK_ROB_W-1:0] viol_rob;
  input logic flush_valid;
  input logic [LK_TID_W-1:0] flush_thread;
  input logic [LK_ROB_W-1:0] flush_rob;
  input logic dc_sb_lev_valid;
  input logic dc_sb_lev_inv;
  input logic [LK_LINE_W-1:0] dc_sb_lev_line;
  input logic sb_lev_valid;
  input logic [LK_THREADS*LK_PROBE_QUEUE-1:0] dis_probe_busy;
  input logic dis_lev_ready;
  input logic dis_sb_ready;
  input logic sb_write_waiting;

  input logic [LK_RPL_ENTRIES-1:0] rpl_entry_valid;
  input logic [LK_RPL_ENTRIES*LK_TID_W-1:0] rpl_entry_thread;
  input logic [LK_THREADS-1:0] rpl_waits_full;
  input logic [LK_THREADS-1:0] alloc_thr_active;
  input logic rpl_wake;

  input logic [LK_LD_PIPES-1:0] mshr_merge;

  input logic l2_req_valid;
  input logic l2_req_ready;
  input logic [LK_L2_REQ_W-1:0] l2_req_opcode;
  input logic [LK_L2_ID_W-1:0] l2_req_id;
  input logic l2_rsp_valid;
  input logic [LK_L2_RSP_W-1:0] l2_rsp_opcode;
  input logic [LK_L2_ID_W-1:0] l2_rsp_id;
  input logic snp_valid;
  input logic snp_ready;
  input logic [LK_LINE_W-1:0] snp_line;
  input logic [LK_SNP_W-1:0] snp_opcode;
  input logic [LK_WBUFS-1:0] wbuf_busy;
  input logic [LK_WBUFS*LK_LINE_W-1:0] wbuf_line;
  input logic [LK_WBUFS-1:0] wbuf_held;
  input logic sb_dc_lock_valid;
  input logic [LK_LINE_W-1:0] sb_dc_lock_line;

  input logic [LK_SB_ENTRIES-1:0] sb_valid;
  input logic [LK_SB_ENTRIES-1:0] sb_thread;
  input logic [LK_SB_ENTRIES*LK_SB_ENTRIES-1:0] sb_older;
  input logic [LK_SB_ENTRIES*2-1:0] sb_epoch;
  input logic [LK_SB_ENTRIES-1:0] sb_merge_a;
  input logic [LK_SB_ENTRIES-1:0] sb_merge_b;

  input logic [LK_TLB_ENTRIES-1:0] tlb_valid;
  input logic [LK_TLB_ENTRIES*LK_TID_W-1:0] tlb_thread;
  input logic [LK_THREADS-1:0] walk_stale;
  input logic ptw_rsp_valid;
  input logic [LK_TID_W-1:0] ptw_rsp_thread;
  input logic [LK_THREADS-1:0] tlb_fault_held;
  input logic sfence_valid;
  input logic sfence_va_valid;
  input logic sfence_asid_valid;

  localparam int P = LK_LD_PIPES;
  localparam int T = LK_THREADS;

  // WRITEBACK OUTCOMES AND REPLAY REASONS
  // Covers are written out one by one, because Verilator counts the covers of a
  // generate loop as one point.
  function automatic logic wb_is(int pipe, logic [LK_OUTCOME_W-1:0] outcome);
    return wb_valid[pipe] && wb_outcome[pipe*LK_OUTCOME_W+:LK_OUTCOME_W] == outcome;
  endfunction

  function automatic logic replay_is(int pipe, logic [LK_REASON_W-1:0] reason);
    return wb_is(pipe, LK_OUT_REPLAY) && wb_reason[pipe*LK_REASON_W+:LK_REASON_W] == reason;
  endfunction

  c_wb_p0_hit : cover property (@(posedge clk) disable iff (!rst_n) wb_is(0, LK_OUT_HIT));
  c_wb_p0_fwd_sq : cover property (@(posedge clk) disable iff (!rst_n) wb_is(0, LK_OUT_FWD_SQ));
  c_wb_p0_fwd_sb : cover property (@(posedge clk) disable iff (!rst_n) wb_is(0, LK_OUT_FWD_SB));
  c_wb_p0_replay : cover property (@(posedge clk) disable iff (!rst_n) wb_is(0, LK_OUT_REPLAY));
  c_wb_p0_except : cover property (@(posedge clk) disable iff (!rst_n) wb_is(0, LK_OUT_EXCEPT));

  c_wb_p1_hit : cover property (@(posedge clk) disable iff (!rst_n) wb_is(1, LK_OUT_HIT));
  c_wb_p1_fwd_sq : cover property (@(posedge clk) disable iff (!rst_n) wb_is(1, LK_OUT_FWD_SQ));
  c_wb_p1_fwd_sb : cover property (@(posedge clk) disable iff (!rst_n) wb_is(1, LK_OUT_FWD_SB));
  c_wb_p1_replay : cover property (@(posedge clk) disable iff (!rst_n) wb_is(1, LK_OUT_REPLAY));
  c_wb_p1_except : cover property (@(posedge clk) disable iff (!rst_n) wb_is(1, LK_OUT_EXCEPT));

  c_replay_p0_bank :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_BANK));
  c_replay_p0_tlb :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_TLB));
  c_replay_p0_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_MSHR));
  c_replay_p0_stdata :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_STDATA));
  c_replay_p0_partial :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_PARTIAL));
  c_replay_p0_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_ATOMIC));
  c_replay_p0_miss :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_MISS));
  c_replay_p0_probe :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(0, LK_RPL_PROBE));

  c_replay_p1_bank :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_BANK));
  c_replay_p1_tlb :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_TLB));
  c_replay_p1_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_MSHR));
  c_replay_p1_stdata :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_STDATA));
  c_replay_p1_partial :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_PARTIAL));
  c_replay_p1_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_ATOMIC));
  c_replay_p1_miss :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_MISS));
  c_replay_p1_probe :
  cover property (@(posedge clk) disable iff (!rst_n) replay_is(1, LK_RPL_PROBE));

  // STORE-LOAD RACE
  // Offset is the load's stage 2 cycle less the store's S2 cycle, on the same line.
  logic [LK_LINE_W-1:0] sta_line[4];
  logic sta_seen[4];
  logic sta_split[4];
  logic [LK_LINE_W-1:0] ld_line[4][P];
  logic ld_seen[4][P];

  always_ff @(posedge clk) begin
    sta_line[0] <= tlb_pa_s2[2*LK_PA_W+LK_LINE_OFF_W+:LK_LINE_W];
    sta_seen[0] <= rst_n && sta_s2_valid;
    sta_split[0] <= sta_s2_half;
    for (int p = 0; p < P; p++) begin
      ld_line[0][p] <= dc_ld_pa_s2[p*LK_PA_W+LK_LINE_OFF_W+:LK_LINE_W];
      ld_seen[0][p] <= rst_n && dc_ld_valid_s2[p];
    end
    for (int depth = 1; depth < 4; depth++) begin
      sta_line[depth] <= sta_line[depth-1];
      sta_seen[depth] <= sta_seen[depth-1];
      sta_split[depth] <= sta_split[depth-1];
      ld_line[depth] <= ld_line[depth-1];
      ld_seen[depth] <= ld_seen[depth-1];
    end
  end

  function automatic logic race(int load_depth, int store_depth, logic split);
    for (int p = 0; p < P; p++)
    if (ld_seen[load_depth][p] && sta_seen[store_depth] && sta_split[store_depth] == split &&
        ld_line[load_depth][p] == sta_line[store_depth])
      return 1'b1;
    return 1'b0;
  endfunction

  // Offsets run from -3 to +3. A negative offset puts the load earlier, so the
  // load is the older sample.
  c_race_m3 :
  cover property (@(posedge clk) disable iff (!rst_n) race(3, 0, 1'b0));
  c_race_m2 :
  cover property (@(posedge clk) disable iff (!rst_n) race(2, 0, 1'b0));
  c_race_m1 :
  cover property (@(posedge clk) disable iff (!rst_n) race(1, 0, 1'b0));
  c_race_p0 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 0, 1'b0));
  c_race_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 1, 1'b0));
  c_race_p2 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 2, 1'b0));
  c_race_p3 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 3, 1'b0));

  c_race_upper_m3 :
  cover property (@(posedge clk) disable iff (!rst_n) race(3, 0, 1'b1));
  c_race_upper_m2 :
  cover property (@(posedge clk) disable iff (!rst_n) race(2, 0, 1'b1));
  c_race_upper_m1 :
  cover property (@(posedge clk) disable iff (!rst_n) race(1, 0, 1'b1));
  c_race_upper_p0 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 0, 1'b1));
  c_race_upper_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 1, 1'b1));
  c_race_upper_p2 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 2, 1'b1));
  c_race_upper_p3 :
  cover property (@(posedge clk) disable iff (!rst_n) race(0, 3, 1'b1));

  // L1 BANKS
  wire same_bank = dc_ld_valid_s2 == 2'b11 &&
      dc_ld_pa_s2[LK_LINE_OFF_W-1:LK_WORD_OFF_W] ==
      dc_ld_pa_s2[LK_PA_W+LK_LINE_OFF_W-1:LK_PA_W+LK_WORD_OFF_W];
  wire same_row = dc_ld_pa_s2[LK_LINE_OFF_W+:LK_DC_SET_W] ==
      dc_ld_pa_s2[LK_PA_W+LK_LINE_OFF_W+:LK_DC_SET_W];

  c_bank_same_row :
  cover property (@(posedge clk) disable iff (!rst_n) same_bank && same_row);
  c_bank_other_row :
  cover property (@(posedge clk) disable iff (!rst_n) same_bank && !same_row);
  c_bank_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) arb_urgent != '0);

  // FILTERS AND VIOLATIONS
  c_saturation_enter_t0 :
  cover property (@(posedge clk) disable iff (!rst_n) !dis_flt_mode[0] ##1 dis_flt_mode[0]);
  c_saturation_leave_t0 :
  cover property (@(posedge clk) disable iff (!rst_n) dis_flt_mode[0] ##1 !dis_flt_mode[0]);
  c_saturation_enter_t1 :
  cover property (@(posedge clk) disable iff (!rst_n) !dis_flt_mode[1] ##1 dis_flt_mode[1]);
  c_saturation_leave_t1 :
  cover property (@(posedge clk) disable iff (!rst_n) dis_flt_mode[1] ##1 !dis_flt_mode[1]);

  c_needless_search :
  cover property (@(posedge clk) disable iff (!rst_n) needless);

  // The source of a line violation is taken from the line event that entered the
  // probe queue last. An invalidation of a line with an SNPINV open is a snoop, any
  // other an eviction.
  logic [1:0] last_event;  // 0 none, 1 snoop, 2 eviction, 3 sibling write
  logic snoop_open;
  logic [LK_LINE_W-1:0] snoop_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_event <= 2'd0;
      snoop_open <= 1'b0;
      snoop_line <= '0;
    end else begin
      if (sb_lev_valid) last_event <= 2'd3;
      else if (dc_sb_lev_valid && dc_sb_lev_inv)
        last_event <= snoop_open && dc_sb_lev_line == snoop_line ? 2'd1 : 2'd2;
      if (snp_valid && snp_ready && snp_opcode == LK_SNP_INV) begin
        snoop_open <= 1'b1;
        snoop_line <= snp_line;
      end else if (dc_sb_lev_valid && dc_sb_lev_line == snoop_line) begin
        snoop_open <= 1'b0;
      end
    end
  end

  wire [LK_ROB_W-1:0] flush_distance = viol_rob - flush_rob;
  wire viol_flush = viol_valid && flush_valid && flush_thread == viol_thread;

  c_viol_store_check :
  cover property (@(posedge clk) disable iff (!rst_n) dis_viol_valid && dis_viol_store);
  c_viol_after_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    dis_viol_valid && !dis_viol_store && last_event == 2'd1);
  c_viol_after_eviction :
  cover property (@(posedge clk) disable iff (!rst_n)
    dis_viol_valid && !dis_viol_store && last_event == 2'd2);
  c_viol_after_sibling_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    dis_viol_valid && !dis_viol_store && last_event == 2'd3);
  c_viol_flush_older :
  cover property (@(posedge clk) disable iff (!rst_n)
    viol_flush && flush_distance != '0 && !flush_distance[LK_ROB_W-1]);
  c_viol_flush_equal :
  cover property (@(posedge clk) disable iff (!rst_n) viol_flush && flush_distance == '0);
  c_viol_flush_younger :
  cover property (@(posedge clk) disable iff (!rst_n) viol_flush && flush_distance[LK_ROB_W-1]);

  // ALLOCATION
  logic [T-1:0] lq_full;
  logic [T-1:0] sq_full;
  logic [T-1:0] lq_cap;
  logic [T-1:0] miss_cap;
  logic two_threads;
  logic full_group;
  int loads;
  int stores;

  always_comb begin
    int lq_total;
    lq_total = 0;
    for (int t = 0; t < T; t++) lq_total += int'(alloc_lq_count[t*LK_LQ_CNT_W+:LK_LQ_CNT_W]);
    for (int t = 0; t < T; t++) begin
      lq_full[t] = lq_total == LQ_ENTRIES;
      sq_full[t] = int'(alloc_sq_count[t*LK_SQ_CNT_W+:LK_SQ_CNT_W]) >= LK_SQ_CAP;
      lq_cap[t] = int'(alloc_lq_count[t*LK_LQ_CNT_W+:LK_LQ_CNT_W]) == LK_LQ_CAP;
      miss_cap[t] = int'(dc_mshr_count[t*LK_MSHR_IDX_W+:LK_MSHR_IDX_W]) > LK_MISS_CAP_MSHRS &&
          int'(alloc_lq_count[t*LK_LQ_CNT_W+:LK_LQ_CNT_W]) >= LK_LQ_MISS_CAP;
    end
    loads = 0;
    stores = 0;
    two_threads = 1'b0;
    for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
      if (!alloc_valid[lane]) continue;
      if (alloc_kind[lane*LK_KIND_W+:LK_KIND_W] == LK_KIND_LOAD) loads++;
      else stores++;
      if (alloc_thread[lane*LK_TID_W+:LK_TID_W] != alloc_thread[0+:LK_TID_W]) two_threads = 1'b1;
    end
    full_group = loads == 3 && stores == 1;
  end

  c_alloc_full_queue :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_ready != 2'b11 && lq_full[0]);
  c_alloc_cap :
  cover property (@(posedge clk) disable iff (!rst_n) !alloc_ready[0] && lq_cap[0] && !lq_full[0]);
  c_alloc_miss_cap :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_ready != 2'b11 && miss_cap != '0);
  c_alloc_two_threads :
  cover property (@(posedge clk) disable iff (!rst_n) two_threads);
  c_alloc_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) full_group);

  // REPLAY QUEUE
  logic [LK_RPL_IDX_W:0] rpl_count[T];
  always_comb begin
    for (int t = 0; t < T; t++) rpl_count[t] = '0;
    for (int entry = 0; entry < LK_RPL_ENTRIES; entry++)
    if (rpl_entry_valid[entry]) rpl_count[rpl_entry_thread[entry]]++;
  end

  c_rpl_shared_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    alloc_thr_active == 2'b11 && (rpl_count[0] == LK_RPL_SHARED_MAX || rpl_count[1] == LK_RPL_SHARED_MAX));
  c_rpl_alone_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rpl_count[0] == LK_RPL_ENTRIES || rpl_count[1] == LK_RPL_ENTRIES));
  c_rpl_wait_limit :
  cover property (@(posedge clk) disable iff (!rst_n) rpl_waits_full != '0);
  c_rpl_parked_woken :
  cover property (@(posedge clk) disable iff (!rst_n) rpl_wake);

  // MISS HANDLING
  wire [LK_MSHR_IDX_W:0] mshr_total = dc_mshr_count[0+:LK_MSHR_IDX_W] +
      dc_mshr_count[LK_MSHR_IDX_W+:LK_MSHR_IDX_W];

  c_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_total == LK_MSHRS);
  c_mshr_quota :
  cover property (@(posedge clk) disable iff (!rst_n)
    alloc_thr_active == 2'b11 && (dc_mshr_count[0+:LK_MSHR_IDX_W] == LK_MSHR_QUOTA_SHARED ||
      dc_mshr_count[LK_MSHR_IDX_W+:LK_MSHR_IDX_W] == LK_MSHR_QUOTA_SHARED));
  c_mshr_merge :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_merge != '0);

  // L2 AND SNOOPS
  logic [LK_MSHRS-1:0] upgrade_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) upgrade_open <= '0;
    else if (l2_req_valid && l2_req_ready && int'(l2_req_id) < LK_MSHRS)
      upgrade_open[l2_req_id] <= l2_req_opcode == LK_L2_UPGRADE;
  end

  logic snoop_on_wbuf;
  logic snoop_on_putm;
  always_comb begin
    snoop_on_wbuf = 1'b0;
    snoop_on_putm = 1'b0;
    for (int w = 0; w < LK_WBUFS; w++)
    if ((wbuf_busy[w] || wbuf_held[w]) && wbuf_line[w*LK_LINE_W+:LK_LINE_W] == snp_line) begin
      snoop_on_wbuf = 1'b1;
      if (wbuf_held[w]) snoop_on_putm = 1'b1;
    end
  end

  c_upgrade_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    l2_rsp_valid && l2_rsp_opcode == LK_L2_DATA && int'(l2_rsp_id) < LK_MSHRS &&
      upgrade_open[l2_rsp_id]);
  c_snoop_from_wbuf :
  cover property (@(posedge clk) disable iff (!rst_n) snp_valid && snp_ready && snoop_on_wbuf);
  c_snoop_over_putm :
  cover property (@(posedge clk) disable iff (!rst_n) snp_valid && snp_ready && snoop_on_putm);
  c_snoop_held_rmw :
  cover property (@(posedge clk) disable iff (!rst_n)
    snp_valid && !snp_ready && sb_dc_lock_valid && sb_dc_lock_line == snp_line);
  // A buffer waiting for its PUTACK is marked by held alone.
  c_wbuf_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (wbuf_busy | wbuf_held) == '1);

  // STORE BUFFER
  logic [$clog2(LK_SB_ENTRIES+1)-1:0] sb_count[T];
  logic sb_fence_held;
  always_comb begin
    for (int t = 0; t < T; t++) sb_count[t] = '0;
    sb_fence_held = 1'b0;
    for (int e = 0; e < LK_SB_ENTRIES; e++) begin
      if (sb_valid[e]) sb_count[sb_thread[e]]++;
      for (int f = 0; f < LK_SB_ENTRIES; f++)
      if (sb_valid[e] && sb_valid[f] && sb_thread[e] == sb_thread[f] &&
          sb_older[e*LK_SB_ENTRIES+f] && sb_epoch[e*2+:2] != sb_epoch[f*2+:2])
        sb_fence_held = 1'b1;
    end
  end

  c_sb_full :
  cover property (@(posedge clk) disable iff (!rst_n) sb_valid == '1);
  c_sb_thread_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    sb_count[0] == LK_SB_THREAD_MAX || sb_count[1] == LK_SB_THREAD_MAX);
  c_sb_combine :
  cover property (@(posedge clk) disable iff (!rst_n) (sb_merge_a | sb_merge_b) != '0);
  c_sb_fence_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) sb_fence_held);
  c_sb_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) sb_dc_lock_valid);

  // TRANSLATION
  logic [$clog2(LK_TLB_ENTRIES+1)-1:0] tlb_count[T];
  always_comb begin
    for (int t = 0; t < T; t++) tlb_count[t] = '0;
    for (int e = 0; e < LK_TLB_ENTRIES; e++) if (tlb_valid[e]) tlb_count[tlb_thread[e]]++;
  end

  c_tlb_thread_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    tlb_count[0] == LK_TLB_THREAD_MAX || tlb_count[1] == LK_TLB_THREAD_MAX);
  c_tlb_stale_walk :
  cover property (@(posedge clk) disable iff (!rst_n) ptw_rsp_valid && walk_stale[ptw_rsp_thread]);
  c_tlb_held_fault :
  cover property (@(posedge clk) disable iff (!rst_n) tlb_fault_held != '0);
  c_sfence_all :
  cover property (@(posedge clk) disable iff (!rst_n) sfence_valid && !sfence_va_valid && !sfence_asid_valid);
  c_sfence_va :
  cover property (@(posedge clk) disable iff (!rst_n) sfence_valid && sfence_va_valid && !sfence_asid_valid);
  c_sfence_asid :
  cover property (@(posedge clk) disable iff (!rst_n) sfence_valid && !sfence_va_valid && sfence_asid_valid);
  c_sfence_va_asid :
  cover property (@(posedge clk) disable iff (!rst_n) sfence_valid && sfence_va_valid && sfence_asid_valid);

  // EXCEPTIONS
  function automatic logic except_is(logic [LK_CAUSE_W-1:0] cause);
    for (int pipe = 0; pipe < P; pipe++)
    if (wb_is(pipe, LK_OUT_EXCEPT) && wb_cause[pipe*LK_CAUSE_W+:LK_CAUSE_W] == cause) return 1'b1;
    return stc_valid && stc_except && stc_cause == cause;
  endfunction

  c_cause_ld_misalign : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_LD_MISALIGN));
  c_cause_ld_access : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_LD_ACCESS));
  c_cause_st_misalign : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_ST_MISALIGN));
  c_cause_st_access : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_ST_ACCESS));
  c_cause_ld_page : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_LD_PAGE));
  c_cause_st_page : cover property (@(posedge clk) disable iff (!rst_n) except_is(LK_CAUSE_ST_PAGE));

  // RESET
  c_reset_busy :
  cover property (@(posedge clk)
    rst_n && alloc_lq_count != '0 && alloc_sq_count != '0 && sb_valid != '0 && rpl_entry_valid != '0
      ##1 !rst_n);

  // PROBE QUEUE
  // The store buffer is held when its drain has a write ready and no room. The L1
  // term takes an event that fills the queue, after which the L1 must wait.
  c_probe_full_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (dis_probe_busy[0+:LK_PROBE_QUEUE] | dis_probe_busy[LK_PROBE_QUEUE+:LK_PROBE_QUEUE]) == '1 &&
      ((dc_sb_lev_valid && !dis_lev_ready) || (sb_write_waiting && !dis_sb_ready)));
endmodule

// Halves of a split load, seen where the writeback is put together.
// lk_agu_wb has no reset of its own, so the covers rely on valid_s4, which the
// load pipe resets.
module lk_cov_half (
    input logic clk,
    input logic valid_s4,
    input logic split_s4,
    input logic half_s4,
    input logic fault_s4,
    input logic lower_except_q
);
  c_upper_fault :
  cover property (@(posedge clk) valid_s4 && split_s4 && half_s4 && fault_s4 && !lower_except_q);
  c_both_fault :
  cover property (@(posedge clk) valid_s4 && split_s4 && half_s4 && fault_s4 && lower_except_q);
endmodule

// Reservation and LR hold of one thread.
module lk_cov_resv (
    input logic clk,
    input logic rst_n,
    input logic lr_exec,
    input logic sc_exec,
    input logic resv_valid,
    input logic hold_valid,
    input logic hold_snoop,
    input logic hold_expire,
    input logic lost_to_write,
    input logic lost_to_line_event
);
  // Why the last reservation ended: 0 never made or used by an SC, 1 write, 2 line event
  logic [1:0] lost;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost <= 2'd0;
    else if (lr_exec || sc_exec) lost <= 2'd0;
    else if (lost_to_write) lost <= 2'd1;
    else if (lost_to_line_event) lost <= 2'd2;
  end

  c_sc_success :
  cover property (@(posedge clk) disable iff (!rst_n) sc_exec && resv_valid);
  c_sc_fail_sibling_write :
  cover property (@(posedge clk) disable iff (!rst_n) sc_exec && !resv_valid && lost == 2'd1);
  c_sc_fail_line_event :
  cover property (@(posedge clk) disable iff (!rst_n) sc_exec && !resv_valid && lost == 2'd2);
  c_sc_no_reservation :
  cover property (@(posedge clk) disable iff (!rst_n) sc_exec && !resv_valid && lost == 2'd0);
  c_lr_hold_expired :
  cover property (@(posedge clk) disable iff (!rst_n) hold_valid && hold_snoop && hold_expire);
endmodule

// TLB entries, by page size on a hit.
module lk_cov_tlb_entry #(
    parameter PORTS = 3
) (
    input logic clk,
    input logic valid_q,
    input logic [2:0] mask_q,
    input logic [PORTS-1:0] entry_match
);
  c_hit_4k :
  cover property (@(posedge clk) valid_q && entry_match != '0 && mask_q == 3'b000);
  c_hit_2m :
  cover property (@(posedge clk) valid_q && entry_match != '0 && mask_q == 3'b001);
  c_hit_1g :
  cover property (@(posedge clk) valid_q && entry_match != '0 && mask_q == 3'b011);
  c_hit_512g :
  cover property (@(posedge clk) valid_q && entry_match != '0 && mask_q == 3'b111);
endmodule

// Victim choice and lock lookup of the L1 service port, in its stage 1.
module lk_cov_svc #(
    parameter WAYS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fill_choice,
    input logic lock_lookup,
    input logic hit,
    input logic [$clog2(WAYS)-1:0] hit_way,
    input logic [WAYS-1:0] leaving,
    input logic [WAYS-1:0] held,
    input logic [WAYS-1:0] locked,
    input logic [WAYS-1:0] candidate,
    input logic [WAYS-1:0] way_valid,
    input logic [$clog2(WAYS)-1:0] plru_way,
    input logic snoop_waits,
    input logic sc_in_hold,
    input logic lock_granted
);
  // A snoop waiting on the line also answers LEAVING, so the mark itself is taken.
  c_drain_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) lock_lookup && hit && leaving[hit_way]);
  c_fill_pinned_set :
  cover property (@(posedge clk) disable iff (!rst_n) fill_choice && candidate == '0);
  c_fill_pinned_lock :
  cover property (@(posedge clk) disable iff (!rst_n) fill_choice && candidate == '0 && locked != '0);
  c_fill_locked_set :
  cover property (@(posedge clk) disable iff (!rst_n) fill_choice && locked == '1);
  // The PLRU way matters only when no invalid way is taken first.
  c_fill_lr_pinned :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_choice && held[plru_way] && candidate != '0 && (candidate & ~way_valid) == '0);
  // Only the SC of the holding thread is granted past a waiting snoop.
  c_sc_over_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    lock_lookup && hit && snoop_waits && sc_in_hold && lock_granted);
endmodule

// Park of a split load in the LQ, woken by an event of the cycle before last alone.
module lk_cov_lq_park #(
    parameter PIPES   = 2,
    parameter THREADS = 2,
    parameter ENTRIES = 72,
    parameter INDEX_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [PIPES-1:0] park_valid,
    input logic [PIPES*INDEX_W-1:0] park_lq,
    input logic [PIPES-1:0] park_epoch,
    input logic [ENTRIES-1:0] entry_live,
    input logic [ENTRIES-1:0] entry_split,
    input logic [ENTRIES-1:0] entry_thread,
    input logic [ENTRIES-1:0] entry_epoch,
    input logic [PIPES*THREADS-1:0] recent_wakes,  // this cycle and the one before
    input logic [PIPES*THREADS-1:0] late_wakes  // the cycle before last
);
  function automatic logic late_park();
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      int entry;
      int port;
      entry = int'(park_lq[pipe*INDEX_W+:INDEX_W]);
      if (!park_valid[pipe] || entry >= ENTRIES) continue;
      port = pipe * THREADS + int'(entry_thread[entry]);
      if (entry_live[entry] && entry_epoch[entry] == park_epoch[pipe] && entry_split[entry] &&
          late_wakes[port] && !recent_wakes[port])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  c_split_park_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_park());
endmodule

// Insert of a split load into the replay queue, woken by an event of the cycle
// before last alone.
module lk_cov_rpl_insert (
    clk,
    rst_n,
    ins_take,
    ins_split,
    ins_thread,
    ins_reason,
    ins_event,
    walk_done,
    mshr_free,
    mshr_none,
    std_valid,
    std_thread,
    std_rob,
    drain_valid,
    drain_thread,
    drain_rob,
    probe_done
);
  `include "lk_defs.vh"
  `include "lk_rob_age.vh"

  localparam int P = LK_LD_PIPES;
  localparam int T = LK_THREADS;
  localparam int BACK = 3;  // this cycle, the one before and the one before that
  localparam int PROBE_W = $clog2(LK_PROBE_QUEUE);

  input logic clk;
  input logic rst_n;
  input logic [P-1:0] ins_take;
  input logic [P-1:0] ins_split;
  input logic [P*LK_TID_W-1:0] ins_thread;
  input logic [P*LK_REASON_W-1:0] ins_reason;
  input logic [P*LK_ROB_W-1:0] ins_event;

  // Wake events, the current cycle lowest
  input logic [BACK*T-1:0] walk_done;
  input logic [BACK*T-1:0] mshr_free;
  input logic [T-1:0] mshr_none;
  input logic [BACK-1:0] std_valid;
  input logic [BACK*LK_TID_W-1:0] std_thread;
  input logic [BACK*LK_ROB_W-1:0] std_rob;
  input logic [BACK-1:0] drain_valid;
  input logic [BACK*LK_TID_W-1:0] drain_thread;
  input logic [BACK*LK_ROB_W-1:0] drain_rob;
  input logic [BACK*LK_PROBE_QUEUE-1:0] probe_done;

  function automatic logic woken_by(int pipe, int back);
    logic [LK_TID_W-1:0] thread;
    logic [LK_ROB_W-1:0] event_id;
    logic drain_after;
    thread   = ins_thread[pipe*LK_TID_W+:LK_TID_W];
    event_id = ins_event[pipe*LK_ROB_W+:LK_ROB_W];
    case (ins_reason[pipe*LK_REASON_W+:LK_REASON_W])
      LK_RPL_BANK: return 1'b1;
      LK_RPL_TLB: return walk_done[back*T+int'(thread)];
      LK_RPL_MSHR: return mshr_free[back*T+int'(thread)] || mshr_none[thread];
      LK_RPL_STDATA:
      return std_valid[back] && std_thread[back*LK_TID_W+:LK_TID_W] == thread &&
          std_rob[back*LK_ROB_W+:LK_ROB_W] == event_id;
      LK_RPL_PARTIAL, LK_RPL_ATOMIC: begin
        drain_after = lk_rob_at_or_after(drain_rob[back*LK_ROB_W+:LK_ROB_W], event_id);
        return drain_valid[back] && drain_thread[back*LK_TID_W+:LK_TID_W] == thread && drain_after;
      end
      LK_RPL_PROBE: return probe_done[back*LK_PROBE_QUEUE+int'(event_id[PROBE_W-1:0])];
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic late_insert();
    for (int pipe = 0; pipe < P; pipe++) begin
      logic late_only;
      late_only = woken_by(pipe, 2) && !woken_by(pipe, 1) && !woken_by(pipe, 0);
      if (ins_take[pipe] && ins_split[pipe] && late_only) return 1'b1;
    end
    return 1'b0;
  endfunction

  c_split_insert_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_insert());
endmodule

bind lk_lsu lk_cov #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_cov (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .alloc_valid      (alloc_valid),
    .alloc_thread     (alloc_thread),
    .alloc_kind       (alloc_kind),
    .alloc_ready      (alloc_ready),
    .alloc_lq_count   (alloc_lq_count),
    .alloc_sq_count   (alloc_sq_count),
    .dc_mshr_count    (dc_mshr_count),
    .wb_valid         (wb_valid),
    .wb_outcome       (wb_outcome),
    .wb_reason        (wb_reason),
    .wb_cause         (wb_cause),
    .stc_valid        (stc_valid),
    .stc_except       (stc_except),
    .stc_cause        (stc_cause),
    .dc_ld_valid_s2   (dc_ld_valid_s2),
    .dc_ld_pa_s2      (dc_ld_pa_s2),
    .sta_s2_valid     (sta_s2_valid),
    .sta_s2_half      (sta_s2_half),
    .tlb_pa_s2        (tlb_pa_s2),
    .arb_urgent       (u_dc.u_arb.urgent),
    .dis_flt_mode     (dis_flt_mode),
    .needless         (u_dis.needless != 0),
    .dis_viol_valid   (dis_viol_valid),
    .dis_viol_store   (dis_viol_store),
    .viol_valid       (viol_valid),
    .viol_thread      (viol_thread),
    .viol_rob         (viol_rob),
    .flush_valid      (flush_valid),
    .flush_thread     (flush_thread),
    .flush_rob        (flush_rob),
    .dc_sb_lev_valid  (dc_sb_lev_valid),
    .dc_sb_lev_inv    (dc_sb_lev_inv),
    .dc_sb_lev_line   (dc_sb_lev_line),
    .sb_lev_valid     (sb_lev_valid),
    .dis_probe_busy   (dis_probe_busy),
    .dis_lev_ready    (dis_lev_ready),
    .dis_sb_ready     (dis_sb_ready),
    .sb_write_waiting (u_sb.u_drain.wr_cand != 0),
    .rpl_entry_valid  (u_rpl.u_entries.entry_valid),
    .rpl_entry_thread (u_rpl.u_entries.entry_thread),
    .rpl_waits_full   (u_rpl.u_entries.waits_full_q),
    .alloc_thr_active (alloc_thr_active),
    .rpl_wake         (rpl_rei_valid != 0),
    .mshr_merge       (u_dc.u_mshr.merge_found),
    .l2_req_valid     (l2_req_valid),
    .l2_req_ready     (l2_req_ready),
    .l2_req_opcode    (l2_req_opcode),
    .l2_req_id        (l2_req_id),
    .l2_rsp_valid     (l2_rsp_valid),
    .l2_rsp_opcode    (l2_rsp_opcode),
    .l2_rsp_id        (l2_rsp_id),
    .snp_valid        (snp_valid),
    .snp_ready        (snp_ready),
    .snp_line         (snp_line),
    .snp_opcode       (snp_opcode),
    .wbuf_busy        (u_dc.u_wb.busy_valid),
    .wbuf_line        (u_dc.u_wb.busy_line),
    .wbuf_held        (u_dc.u_wb.held_valid),
    .sb_dc_lock_valid (sb_dc_lock_valid),
    .sb_dc_lock_line  (sb_dc_lock_line),
    .sb_valid         (u_sb.ent_valid),
    .sb_thread        (u_sb.ent_thread),
    .sb_older         (u_sb.older),
    .sb_epoch         (u_sb.ent_epoch),
    .sb_merge_a       (u_sb.merge_a),
    .sb_merge_b       (u_sb.merge_b),
    .tlb_valid        (u_tlb.entry_valid),
    .tlb_thread       (u_tlb.entry_thread),
    .walk_stale       (u_tlb.u_walk.stale_q),
    .ptw_rsp_valid    (ptw_rsp_valid),
    .ptw_rsp_thread   (ptw_rsp_thread),
    .tlb_fault_held   (u_tlb.held_valid),
    .sfence_valid     (sfence_valid),
    .sfence_va_valid  (sfence_va_valid),
    .sfence_asid_valid(sfence_asid_valid)
);

bind lk_agu_wb lk_cov_half u_lk_cov_half (
    .clk           (clk),
    .valid_s4      (valid_s4),
    .split_s4      (split_s4),
    .half_s4       (half_s4),
    .fault_s4      (fault_s4),
    .lower_except_q(lower_except_q)
);

bind lk_sb_resv lk_cov_resv u_lk_cov_resv (
    .clk               (clk),
    .rst_n             (rst_n),
    .lr_exec           (lr_exec),
    .sc_exec           (sc_exec),
    .resv_valid        (resv_valid),
    .hold_valid        (hold_valid),
    .hold_snoop        (hold_snoop),
    .hold_expire       (expire),
    .lost_to_write     (resv_valid && other_write_valid && other_write_line == resv_line),
    .lost_to_line_event(resv_valid && lev_valid && lev_inv && lev_line == resv_line)
);

bind lk_tlb_entry lk_cov_tlb_entry u_lk_cov_tlb_entry (
    .clk        (clk),
    .valid_q    (valid_q),
    .mask_q     (mask_q),
    .entry_match(entry_match)
);

bind lk_dc_svc lk_cov_svc #(
    .WAYS(WAYS)
) u_lk_cov_svc (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_choice (kind_q == KIND_FILL && !finish_q),
    .lock_lookup (kind_q == KIND_LOCK),
    .hit         (hit),
    .hit_way     (hit_way),
    .leaving     (leaving),
    .held        (held),
    .locked      (locked),
    .candidate   (candidate),
    .way_valid   (way_valid),
    .plru_way    (plru_way),
    .snoop_waits (snoop_waits_here),
    .sc_in_hold  (sc_in_hold),
    .lock_granted(lck_status_s1 == RSP_GRANT)
);

bind lk_lq_entries lk_cov_lq_park #(
    .PIPES  (P),
    .THREADS(LK_THREADS),
    .ENTRIES(N),
    .INDEX_W(IW)
) u_lk_cov_lq_park (
    .clk         (clk),
    .rst_n       (rst_n),
    .park_valid  (park_valid),
    .park_lq     (park_lq),
    .park_epoch  (park_epoch),
    .entry_live  (entry_live),
    .entry_split (entry_split),
    .entry_thread(entry_thread),
    .entry_epoch (entry_epoch),
    .recent_wakes(port_wakes),
    .late_wakes  (port_split_wakes)
);

bind lk_rpl_entries lk_cov_rpl_insert u_lk_cov_rpl_insert (
    .clk         (clk),
    .rst_n       (rst_n),
    .ins_take    (ins_take),
    .ins_split   (ins_split_s4),
    .ins_thread  (ins_thread_s4),
    .ins_reason  (ins_reason_s4),
    .ins_event   (ins_event_s4),
    .walk_done   ({walk_done_q2, walk_done_q, tlb_walk_done}),
    .mshr_free   ({mshr_free_q2, mshr_free_q, dc_mshr_free}),
    .mshr_none   (mshr_none),
    .std_valid   ({std_valid_q2, std_valid_q, sq_wake_std_valid}),
    .std_thread  ({std_thread_q2, std_thread_q, sq_wake_std_thread}),
    .std_rob     ({std_rob_q2, std_rob_q, sq_wake_std_rob}),
    .drain_valid ({drain_valid_q2, drain_valid_q, sq_wake_drain_valid}),
    .drain_thread({drain_thread_q2, drain_thread_q, sq_wake_drain_thread}),
    .drain_rob   ({drain_rob_q2, drain_rob_q, sq_wake_drain_rob}),
    .probe_done  ({probe_done_q2, probe_done_q, dis_probe_done})
);

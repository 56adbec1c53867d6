// Disambiguation of stores and line events against the loads of both threads.
module lk_dis #(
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
    dis_viol_kill,
    dis_viol_rob,
    dis_viol_pc,
    dis_viol_store,
    dis_viol_sq,

    reg_full_search,
    dis_flt_mode,
    dis_event_inc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam RW = LK_ROB_W;
  localparam T = LK_THREADS;
  localparam P = LK_LD_PIPES;
  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam LW = LK_LINE_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam FIW = LK_FLT_IDX_W;
  localparam HALF_IDX_W = LK_FLT_HASHES * FIW;
  localparam RM_LANES = LK_CMT_LOADS_MAX + 2;
  localparam RM_HALVES = 2 * RM_LANES;
  localparam EVENT_W = T * LK_CNT_COUNT * LK_CNT_INC_W;
  localparam FLT_DEC_W = 5;  // up to 20 decrements, as the filter counts them
  localparam SLOT_COUNT_W = RM_HALVES * LK_FLT_HASHES * FLT_DEC_W;

  input wire clk;
  input wire rst_n;

  input wire [P-1:0] agu_flt_valid_s3;
  input wire [P*LK_TID_W-1:0] agu_flt_thread_s3;
  input wire [P*IW-1:0] agu_flt_lq_s3;
  input wire [P-1:0] agu_flt_epoch_s3;
  input wire [P-1:0] agu_flt_half_s3;
  input wire [P*LW-1:0] agu_flt_line_s3;
  input wire [N-1:0] lq_epoch;
  input wire [2*N-1:0] lq_flt_ins;
  output reg [P-1:0] s3_flt_valid;
  output wire [P*IW-1:0] s3_flt_lq;
  output wire [P-1:0] s3_flt_epoch;
  output wire [P-1:0] s3_flt_half;
  output wire [P*HALF_IDX_W-1:0] s3_flt_idx;
  output wire [P-1:0] dis_probe_replay_s3;
  output wire [P*SLOT_W-1:0] dis_probe_slot_s3;

  input wire [RM_LANES-1:0] rm_thread;
  input wire [RM_HALVES-1:0] rm_flt_valid;
  input wire [RM_HALVES*HALF_IDX_W-1:0] rm_flt_idx;
  output reg flt_walk_ready;

  input wire agu_sta_valid_s3;
  input wire [LK_TID_W-1:0] agu_sta_thread_s3;
  input wire [RW-1:0] agu_sta_rob_s3;
  input wire [JW-1:0] agu_sta_sq_s3;
  input wire agu_sta_half_s3;
  input wire [WORD_W-1:0] agu_sta_word_s3;
  input wire [LK_WORD_BYTES-1:0] agu_sta_mask_s3;
  output wire scam_valid;
  output wire [LK_TID_W-1:0] scam_thread;
  output wire [RW-1:0] scam_rob;
  output wire [2*WORD_W-1:0] scam_word;
  output wire [2*LK_WORD_BYTES-1:0] scam_mask;
  input wire scam_hit;
  input wire [RW-1:0] scam_ld_rob;
  input wire [LK_PC_W-1:0] scam_ld_pc;

  input wire dc_sb_lev_valid;
  input wire [LW-1:0] dc_sb_lev_line;
  input wire dc_sb_lev_inv;
  output wire dis_lev_ready;
  input wire dc_sbw_valid;
  input wire [LK_TID_W-1:0] dc_sbw_thread;
  input wire [LW-1:0] dc_sbw_line;
  input wire sb_dc_wr_valid;
  input wire dc_sb_wr_ready;
  input wire [LK_BANKS-1:0] sb_dc_wr_banks;
  input wire sb_lev_valid;
  input wire [LK_TID_W-1:0] sb_lev_thread;
  input wire [LW-1:0] sb_lev_line;
  output wire dis_sb_ready;
  output wire [Q-1:0] lsnap_valid;
  output wire [Q*LK_TID_W-1:0] lsnap_thread;
  output wire lcam_valid;
  output wire [Q-1:0] lcam_hot;
  output wire [LW-1:0] lcam_line;
  input wire lcam_hit;
  input wire [RW-1:0] lcam_ld_rob;
  input wire [LK_PC_W-1:0] lcam_ld_pc;
  output wire [T*Q-1:0] dis_probe_busy;
  output wire [Q-1:0] dis_probe_done;

  input wire [T-1:0] kill_valid;
  input wire [T*RW-1:0] kill_rob;

  output wire dis_viol_valid;
  output wire [LK_TID_W-1:0] dis_viol_thread;
  output wire [T-1:0] dis_viol_kill;  // violation per thread
  output wire [RW-1:0] dis_viol_rob;
  output wire [LK_PC_W-1:0] dis_viol_pc;
  output wire dis_viol_store;
  output wire [JW-1:0] dis_viol_sq;

  input wire [T-1:0] reg_full_search;
  output wire [T-1:0] dis_flt_mode;
  output reg [EVENT_W-1:0] dis_event_inc;

  genvar gen;
  integer pipe;
  integer entry;
  integer lane;
  integer thread;

  // LOAD INSERTS
  // A half is counted once and only in its entry's current epoch, as the LQ
  // records it for the removal.
  wire [P*FIW-1:0] ins_index_a;
  wire [P*FIW-1:0] ins_index_b;
  reg [P-1:0] ins_epoch_now;
  reg [P-1:0] ins_present;

  generate
    for (gen = 0; gen < P; gen = gen + 1) begin : g_ins_hash
      lk_h3_hash #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_hash (
          .line_addr(agu_flt_line_s3[gen*LW+:LW]),
          .index_a  (ins_index_a[gen*FIW+:FIW]),
          .index_b  (ins_index_b[gen*FIW+:FIW])
      );
      assign s3_flt_idx[gen*HALF_IDX_W+:HALF_IDX_W] = {
        ins_index_b[gen*FIW+:FIW], ins_index_a[gen*FIW+:FIW]
      };
    end
  endgenerate

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      ins_epoch_now[pipe] = 1'b0;
      ins_present[pipe]   = 1'b0;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (agu_flt_lq_s3[pipe*IW+:IW] == entry[IW-1:0]) begin
          ins_epoch_now[pipe] = lq_epoch[entry];
          ins_present[pipe]   = agu_flt_half_s3[pipe] ? lq_flt_ins[N+entry] : lq_flt_ins[entry];
        end
      end
      s3_flt_valid[pipe] = agu_flt_valid_s3[pipe] && !ins_present[pipe] &&
          ins_epoch_now[pipe] == agu_flt_epoch_s3[pipe];
    end
  end

  assign s3_flt_lq = agu_flt_lq_s3;
  assign s3_flt_epoch = agu_flt_epoch_s3;
  assign s3_flt_half = agu_flt_half_s3;

  // REMOVALS
  // Lanes are counted a cycle after they arrive, so that the counter update
  // starts from flops. A late decrement can only add a search.
  reg [RM_LANES-1:0] rm_thread_q;
  reg [RM_HALVES-1:0] rm_valid_q;
  reg [RM_HALVES*HALF_IDX_W-1:0] rm_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rm_valid_q <= {RM_HALVES{1'b0}};
    else rm_valid_q <= rm_flt_valid;
  end

  always @(posedge clk) begin
    rm_thread_q <= rm_thread;
    rm_idx_q <= rm_flt_idx;
  end

  // FILTERS
  // Probe 0 is the store probe, probe 1 the probe queue's.
  wire [HALF_IDX_W-1:0] store_idx;
  wire [HALF_IDX_W-1:0] line_idx;
  wire [T*2-1:0] probe_any;
  wire [T-1:0] search_all = dis_flt_mode | reg_full_search;

  generate
    for (gen = 0; gen < T; gen = gen + 1) begin : g_filter
      reg [P-1:0] ins_mine;
      reg [RM_HALVES-1:0] rm_mine;
      reg [RM_HALVES-1:0] rm_mine_ahead;
      wire [SLOT_COUNT_W-1:0] rm_slot_count;

      always @(*) begin
        for (pipe = 0; pipe < P; pipe = pipe + 1)
        ins_mine[pipe] = s3_flt_valid[pipe] && agu_flt_thread_s3[pipe*LK_TID_W+:LK_TID_W] == gen[LK_TID_W-1:0];
        for (lane = 0; lane < RM_HALVES; lane = lane + 1) begin
          rm_mine[lane] = rm_valid_q[lane] && rm_thread_q[lane/2] == gen[LK_TID_W-1:0];
          rm_mine_ahead[lane] = rm_flt_valid[lane] && rm_thread[lane/2] == gen[LK_TID_W-1:0];
        end
      end

      lk_dis_rm_count #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_rm_count (
          .clk            (clk),
          .rst_n          (rst_n),
          .rm_valid       (rm_mine_ahead),
          .rm_idx         (rm_flt_idx),
          .rm_slot_count_q(rm_slot_count)
      );

      lk_dis_filter #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_filter (
          .clk          (clk),
          .rst_n        (rst_n),
          .ins_valid    (ins_mine),
          .ins_idx      (s3_flt_idx),
          .rm_valid     (rm_mine),
          .rm_idx       (rm_idx_q),
          .rm_slot_count(rm_slot_count),
          .probe_idx    ({line_idx, store_idx}),
          .probe_any    (probe_any[gen*2+:2]),
          .flt_mode     (dis_flt_mode[gen])
      );
    end
  endgenerate

  // STORE PROBES
  wire store_hit = search_all[agu_sta_thread_s3] || probe_any[agu_sta_thread_s3*2];
  wire [T-1:0] store_hot;
  wire [JW-1:0] store_sq;

  lk_dis_store #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill_valid       (kill_valid),
      .kill_rob         (kill_rob),
      .agu_sta_valid_s3 (agu_sta_valid_s3),
      .agu_sta_thread_s3(agu_sta_thread_s3),
      .agu_sta_rob_s3   (agu_sta_rob_s3),
      .agu_sta_sq_s3    (agu_sta_sq_s3),
      .agu_sta_half_s3  (agu_sta_half_s3),
      .agu_sta_word_s3  (agu_sta_word_s3),
      .agu_sta_mask_s3  (agu_sta_mask_s3),
      .probe_idx        (store_idx),
      .probe_hit        (store_hit),
      .scam_valid       (scam_valid),
      .scam_thread      (scam_thread),
      .scam_rob         (scam_rob),
      .scam_word        (scam_word),
      .scam_mask        (scam_mask),
      .store_hot        (store_hot),
      .store_sq         (store_sq)
  );

  // PROBE QUEUE
  wire line_probe_valid;
  wire [LK_TID_W-1:0] line_probe_thread;
  wire line_hit = search_all[line_probe_thread] || probe_any[line_probe_thread*2+1];
  wire [LK_TID_W-1:0] search_thread;
  wire result_valid;
  wire [SLOT_W-1:0] result_slot;
  wire [LK_TID_W-1:0] result_thread;
  wire [Q-1:0] line_done;

  lk_dis_queue #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .dc_sb_lev_valid    (dc_sb_lev_valid),
      .dc_sb_lev_line     (dc_sb_lev_line),
      .dc_sb_lev_inv      (dc_sb_lev_inv),
      .dc_sbw_valid       (dc_sbw_valid),
      .dc_sbw_thread      (dc_sbw_thread),
      .dc_sbw_line        (dc_sbw_line),
      .sb_dc_wr_valid     (sb_dc_wr_valid),
      .dc_sb_wr_ready     (dc_sb_wr_ready),
      .sb_dc_wr_banks     (sb_dc_wr_banks),
      .sb_lev_valid       (sb_lev_valid),
      .sb_lev_thread      (sb_lev_thread),
      .sb_lev_line        (sb_lev_line),
      .dis_lev_ready      (dis_lev_ready),
      .dis_sb_ready       (dis_sb_ready),
      .lsnap_valid        (lsnap_valid),
      .lsnap_thread       (lsnap_thread),
      .probe_valid        (line_probe_valid),
      .probe_thread       (line_probe_thread),
      .probe_idx          (line_idx),
      .probe_hit          (line_hit),
      .lcam_valid         (lcam_valid),
      .lcam_hot           (lcam_hot),
      .lcam_line          (lcam_line),
      .search_thread      (search_thread),
      .result_valid       (result_valid),
      .result_slot        (result_slot),
      .result_thread      (result_thread),
      .line_done          (line_done),
      .agu_flt_valid_s3   (agu_flt_valid_s3),
      .agu_flt_thread_s3  (agu_flt_thread_s3),
      .agu_flt_line_s3    (agu_flt_line_s3),
      .dis_probe_replay_s3(dis_probe_replay_s3),
      .dis_probe_slot_s3  (dis_probe_slot_s3),
      .dis_probe_busy     (dis_probe_busy),
      .dis_probe_done     (dis_probe_done)
  );

  // VIOLATIONS
  lk_dis_viol #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_viol (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_rob       (kill_rob),
      .store_hot      (store_hot),
      .store_sq       (store_sq),
      .scam_hit       (scam_hit),
      .scam_ld_rob    (scam_ld_rob),
      .scam_ld_pc     (scam_ld_pc),
      .result_valid   (result_valid),
      .result_slot    (result_slot),
      .result_thread  (result_thread),
      .lcam_hit       (lcam_hit),
      .lcam_ld_rob    (lcam_ld_rob),
      .lcam_ld_pc     (lcam_ld_pc),
      .line_done      (line_done),
      .dis_viol_valid (dis_viol_valid),
      .dis_viol_thread(dis_viol_thread),
      .dis_viol_kill  (dis_viol_kill),
      .dis_viol_rob   (dis_viol_rob),
      .dis_viol_pc    (dis_viol_pc),
      .dis_viol_store (dis_viol_store),
      .dis_viol_sq    (dis_viol_sq)
  );

  // WALK READY
  // Every lane is taken on arrival, and the walk is held only in reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flt_walk_ready <= 1'b0;
    else flt_walk_ready <= 1'b1;
  end

  // COUNTER EVENTS
  reg [LK_CNT_INC_W-1:0] probes;
  reg [LK_CNT_INC_W-1:0] searches;
  reg [LK_CNT_INC_W-1:0] needless;

  always @(*) begin
    dis_event_inc = {EVENT_W{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      probes   = {LK_CNT_INC_W{1'b0}};
      searches = {LK_CNT_INC_W{1'b0}};
      needless = {LK_CNT_INC_W{1'b0}};
      if (agu_sta_valid_s3 && agu_sta_thread_s3 == thread[LK_TID_W-1:0]) probes = probes + 1'b1;
      if (line_probe_valid && line_probe_thread == thread[LK_TID_W-1:0]) probes = probes + 1'b1;
      if (scam_valid && scam_thread == thread[LK_TID_W-1:0]) searches = searches + 1'b1;
      if (lcam_valid && search_thread == thread[LK_TID_W-1:0]) searches = searches + 1'b1;
      if (store_hot[thread] && !scam_hit) needless = needless + 1'b1;
      if (result_valid && !lcam_hit && result_thread == thread[LK_TID_W-1:0])
        needless = needless + 1'b1;
      dis_event_inc[(thread*LK_CNT_COUNT+LK_CNT_FLT_PROBES)*LK_CNT_INC_W+:LK_CNT_INC_W] = probes;
      dis_event_inc[(thread*LK_CNT_COUNT+LK_CNT_LQ_SEARCHES)*LK_CNT_INC_W+:LK_CNT_INC_W] = searches;
      dis_event_inc[(thread*LK_CNT_COUNT+LK_CNT_NEEDLESS)*LK_CNT_INC_W+:LK_CNT_INC_W] = needless;
      dis_event_inc[(thread*LK_CNT_COUNT+LK_CNT_VIOLATIONS)*LK_CNT_INC_W] = dis_viol_kill[thread];
    end
  end

endmodule

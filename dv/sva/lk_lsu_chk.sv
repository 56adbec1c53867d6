// Port checker of lk_lsu, bound to every instance.
module lk_lsu_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_thread,
    alloc_kind,
    alloc_amo_op,
    alloc_aq,
    alloc_rl,
    alloc_rob,
    alloc_pc,
    alloc_ready,
    alloc_lq,
    alloc_sq,
    pred_valid,
    pred_sq,
    ld_valid,
    ld_thread,
    ld_lq,
    ld_base,
    ld_offset,
    ld_size,
    ld_ready,
    sta_valid,
    sta_thread,
    sta_sq,
    sta_size,
    sta_ready,
    std_valid,
    std_thread,
    std_sq,
    std_ready,
    wb_valid,
    wb_thread,
    wb_lq,
    wb_rob,
    wb_outcome,
    wb_fwd_sq,
    stc_valid,
    stc_thread,
    stc_sq,
    stc_rob,
    stc_except,
    ord_valid,
    ord_thread,
    ord_rob,
    cmt_valid,
    cmt_thread,
    cmt_rob,
    cmt_kind,
    flush_valid,
    flush_thread,
    flush_rob,
    viol_valid,
    viol_thread,
    viol_rob,
    viol_pc,
    xlat_priv,
    sfence_valid,
    ptw_req_valid,
    ptw_req_ready,
    ptw_req_thread,
    ptw_req_vpn,
    ptw_req_satp,
    ptw_rsp_valid,
    ptw_rsp_thread,
    ptw_rsp_fault,
    l2_req_valid,
    l2_req_ready,
    l2_req_opcode,
    l2_req_id,
    l2_req_line,
    l2_req_beat,
    l2_req_data,
    l2_rsp_valid,
    l2_rsp_opcode,
    l2_rsp_id,
    l2_rsp_grant,
    l2_rsp_beat,
    snp_valid,
    snp_ready,
    snp_opcode,
    snp_line,
    snp_rsp_valid,
    snp_rsp_ready,
    snp_rsp_opcode,
    snp_rsp_id,
    snp_rsp_beat,
    snp_rsp_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LK_ALLOC_LANES-1:0] alloc_valid;
  input logic [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  input logic [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  input logic [LK_ALLOC_LANES*LK_AMO_OP_W-1:0] alloc_amo_op;
  input logic [LK_ALLOC_LANES-1:0] alloc_aq;
  input logic [LK_ALLOC_LANES-1:0] alloc_rl;
  input logic [LK_ALLOC_LANES*LK_ROB_W-1:0] alloc_rob;
  input logic [LK_ALLOC_LANES*LK_PC_W-1:0] alloc_pc;
  input logic [LK_THREADS-1:0] alloc_ready;
  input logic [LK_ALLOC_LANES*LK_LQ_IDX_W-1:0] alloc_lq;
  input logic [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] alloc_sq;
  input logic [LK_ALLOC_LANES-1:0] pred_valid;
  input logic [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] pred_sq;
  input logic [LK_LD_PIPES-1:0] ld_valid;
  input logic [LK_LD_PIPES*LK_TID_W-1:0] ld_thread;
  input logic [LK_LD_PIPES*LK_LQ_IDX_W-1:0] ld_lq;
  input logic [LK_LD_PIPES*LK_XLEN-1:0] ld_base;
  input logic [LK_LD_PIPES*LK_OFFSET_W-1:0] ld_offset;
  input logic [LK_LD_PIPES*LK_SIZE_W-1:0] ld_size;
  input logic [LK_LD_PIPES*LK_THREADS-1:0] ld_ready;
  input logic sta_valid;
  input logic [LK_TID_W-1:0] sta_thread;
  input logic [LK_SQ_IDX_W-1:0] sta_sq;
  input logic [LK_SIZE_W-1:0] sta_size;
  input logic [LK_THREADS-1:0] sta_ready;
  input logic std_valid;
  input logic [LK_TID_W-1:0] std_thread;
  input logic [LK_SQ_IDX_W-1:0] std_sq;
  input logic [LK_THREADS-1:0] std_ready;
  input logic [LK_LD_PIPES-1:0] wb_valid;
  input logic [LK_LD_PIPES*LK_TID_W-1:0] wb_thread;
  input logic [LK_LD_PIPES*LK_LQ_IDX_W-1:0] wb_lq;
  input logic [LK_LD_PIPES*LK_ROB_W-1:0] wb_rob;
  input logic [LK_LD_PIPES*LK_OUTCOME_W-1:0] wb_outcome;
  input logic [LK_LD_PIPES*LK_SQ_IDX_W-1:0] wb_fwd_sq;
  input logic stc_valid;
  input logic [LK_TID_W-1:0] stc_thread;
  input logic [LK_SQ_IDX_W-1:0] stc_sq;
  input logic [LK_ROB_W-1:0] stc_rob;
  input logic stc_except;
  input logic ord_valid;
  input logic [LK_TID_W-1:0] ord_thread;
  input logic [LK_ROB_W-1:0] ord_rob;
  input logic [LK_CMT_LANES-1:0] cmt_valid;
  input logic [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  input logic [LK_CMT_LANES*LK_ROB_W-1:0] cmt_rob;
  input logic [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;
  input logic flush_valid;
  input logic [LK_TID_W-1:0] flush_thread;
  input logic [LK_ROB_W-1:0] flush_rob;
  input logic viol_valid;
  input logic [LK_TID_W-1:0] viol_thread;
  input logic [LK_ROB_W-1:0] viol_rob;
  input logic [LK_PC_W-1:0] viol_pc;
  input logic [LK_THREADS*LK_PRIV_W-1:0] xlat_priv;
  input logic sfence_valid;
  input logic ptw_req_valid;
  input logic ptw_req_ready;
  input logic [LK_TID_W-1:0] ptw_req_thread;
  input logic [LK_VPN_W-1:0] ptw_req_vpn;
  input logic [LK_SATP_W-1:0] ptw_req_satp;
  input logic ptw_rsp_valid;
  input logic [LK_TID_W-1:0] ptw_rsp_thread;
  input logic [LK_PTW_FAULT_W-1:0] ptw_rsp_fault;
  input logic l2_req_valid;
  input logic l2_req_ready;
  input logic [LK_L2_REQ_W-1:0] l2_req_opcode;
  input logic [LK_L2_ID_W-1:0] l2_req_id;
  input logic [LK_LINE_W-1:0] l2_req_line;
  input logic [LK_BEAT_W-1:0] l2_req_beat;
  input logic [LK_REFILL_W-1:0] l2_req_data;
  input logic l2_rsp_valid;
  input logic [LK_L2_RSP_W-1:0] l2_rsp_opcode;
  input logic [LK_L2_ID_W-1:0] l2_rsp_id;
  input logic [LK_MESI_W-1:0] l2_rsp_grant;
  input logic [LK_BEAT_W-1:0] l2_rsp_beat;
  input logic snp_valid;
  input logic snp_ready;
  input logic [LK_SNP_W-1:0] snp_opcode;
  input logic [LK_LINE_W-1:0] snp_line;
  input logic snp_rsp_valid;
  input logic snp_rsp_ready;
  input logic [LK_SNPRSP_W-1:0] snp_rsp_opcode;
  input logic [LK_L2_ID_W-1:0] snp_rsp_id;
  input logic [LK_BEAT_W-1:0] snp_rsp_beat;
  input logic [LK_REFILL_W-1:0] snp_rsp_data;

  localparam int ROBS = 1 << LK_ROB_W;
  localparam int OPS = LK_THREADS * ROBS;
  localparam int LQ_SLOTS = 1 << LK_LQ_IDX_W;
  localparam int SQ_SLOTS = 1 << LK_SQ_IDX_W;
  localparam int L2_IDS = LK_MSHRS + LK_WBUFS;
  localparam int WB_DEPTH = 4;  // a pass writes back 3 or 4 cycles after its issue
  localparam int OP_W = LK_TID_W + LK_ROB_W;

  // ROB ORDER
  function automatic logic older(input logic [LK_ROB_W-1:0] first,
                                 input logic [LK_ROB_W-1:0] second);
    logic [LK_ROB_W-1:0] distance;
    distance = second - first;
    return distance != 0 && distance < LK_ROB_WINDOW;
  endfunction

  function automatic logic at_or_after(input logic [LK_ROB_W-1:0] rob,
                                       input logic [LK_ROB_W-1:0] first);
    logic [LK_ROB_W-1:0] distance;
    distance = rob - first;
    return distance < LK_ROB_WINDOW;
  endfunction

  function automatic logic ordered_kind(input logic [LK_KIND_W-1:0] kind);
    return kind == LK_KIND_FENCE || kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO;
  endfunction

  function automatic int po_slot(input int thread, input logic [LK_ROB_W-1:0] head,
                                 input int offset);
    int position;
    position = (int'(head) + offset) % ROBS;
    return thread * ROBS + position;
  endfunction

  function automatic logic [OP_W-1:0] op_of(input logic [LK_TID_W-1:0] thread,
                                            input logic [LK_ROB_W-1:0] rob);
    return {thread, rob};
  endfunction

  // RESET WINDOW
  // Rising edges seen with rst_n high, saturating at 4. A count of 3 marks the first cycle.
  logic [2:0] high_edges;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges <= 3'd0;
    else if (high_edges != 3'd4) high_edges <= high_edges + 3'd1;
  end
  wire in_reset = high_edges < 3'd3;
  wire first_cycle = high_edges == 3'd3;
  wire checks_off = high_edges == 3'd0;  // rst_n low, and nothing transfers before edge 3

  // TRANSFERS
  logic [LK_ALLOC_LANES-1:0] alloc_xfer;
  logic [LK_LD_PIPES-1:0] ld_xfer;
  always_comb begin
    for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
      alloc_xfer[lane] = alloc_valid[lane] && alloc_ready[alloc_thread[lane]];
    end
    for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
      ld_xfer[pipe] = ld_valid[pipe] && ld_ready[pipe*LK_THREADS+int'(ld_thread[pipe])];
    end
  end
  wire sta_xfer = sta_valid && sta_ready[sta_thread];
  wire std_xfer = std_valid && std_ready[std_thread];
  wire ptw_xfer = ptw_req_valid && ptw_req_ready;
  wire l2_req_xfer = l2_req_valid && l2_req_ready;
  wire snp_xfer = snp_valid && snp_ready;
  wire snp_rsp_xfer = snp_rsp_valid && snp_rsp_ready;

  // OP TABLE
  // One row per thread and ROB id, for the op that last held the id.
  logic op_live[OPS];  // allocated, not discarded, not committed
  logic op_discarded[OPS];
  logic [LK_KIND_W-1:0] op_kind[OPS];
  logic [LK_LQ_IDX_W-1:0] op_lq[OPS];
  logic [LK_SQ_IDX_W-1:0] op_sq[OPS];
  logic [LK_PC_W-1:0] op_pc[OPS];
  logic op_issued[OPS];
  logic op_final[OPS];
  logic op_final_ok[OPS];
  logic op_except[OPS];
  logic op_sta[OPS];
  logic op_std[OPS];
  logic op_stc[OPS];
  logic [31:0] op_sta_cycle[OPS];
  logic ord_pending[OPS];
  logic [LK_ROB_W:0] ord_count[LK_THREADS];

  // QUEUE ENTRIES
  logic lq_held[LQ_SLOTS];
  logic [LK_TID_W-1:0] lq_thread[LQ_SLOTS];
  logic [LK_ROB_W-1:0] lq_rob[LQ_SLOTS];
  logic lq_used[LQ_SLOTS];
  logic sq_held[SQ_SLOTS];  // by an uncommitted op
  logic sq_committed[SQ_SLOTS];  // by a committed op that may not have left yet
  logic [LK_TID_W-1:0] sq_thread[SQ_SLOTS];
  logic [LK_ROB_W-1:0] sq_rob[SQ_SLOTS];
  logic sq_used[SQ_SLOTS];
  // The op that held an entry before its last allocation. A load whose stage 2
  // selected a committed store still names it after the entry is reused.
  logic sq_prev_committed[SQ_SLOTS];
  logic [LK_TID_W-1:0] sq_prev_thread[SQ_SLOTS];
  logic [31:0] sq_alloc_cycle[SQ_SLOTS];
  logic [LK_LQ_CNT_W-1:0] lq_count[LK_THREADS];
  logic [LK_SQ_CNT_W-1:0] sq_count[LK_THREADS];

  // PROGRAM ORDER
  // Live ops of a thread, oldest at the head. Commits leave at the head, flushes at the tail.
  logic [LK_ROB_W-1:0] po_rob[OPS];
  logic [LK_ROB_W-1:0] po_head[LK_THREADS];
  logic [LK_ROB_W:0] po_count[LK_THREADS];
  // A thread's last commit is compared with later ids only while every id allocated since
  // lies in the 127 ids after it, because the core may reuse ids past that.
  logic [LK_ROB_W-1:0] last_commit[LK_THREADS];
  logic last_commit_near[LK_THREADS];

  // EXPECTED WRITEBACKS
  // Slot k holds the pass due k cycles after the current one.
  logic exp_valid[LK_LD_PIPES][WB_DEPTH];
  logic [LK_TID_W-1:0] exp_thread[LK_LD_PIPES][WB_DEPTH];
  logic [LK_LQ_IDX_W-1:0] exp_lq[LK_LD_PIPES][WB_DEPTH];
  logic [LK_ROB_W-1:0] exp_rob[LK_LD_PIPES][WB_DEPTH];

  // PREDICTION
  logic pred_load_q[LK_ALLOC_LANES];
  logic [LK_TID_W-1:0] pred_thread_q[LK_ALLOC_LANES];
  logic [LK_ROB_W-1:0] pred_rob_q[LK_ALLOC_LANES];

  // WALKS AND L2 TRANSACTIONS
  logic walk_open[LK_THREADS];
  logic l2_open[L2_IDS];
  logic [LK_L2_REQ_W-1:0] l2_opcode[L2_IDS];
  logic [LK_LINE_W-1:0] l2_line[L2_IDS];
  logic l2_data_seen[L2_IDS];  // DATA beat 0 arrived
  logic l2_granted[L2_IDS];  // DATA beat 1 or UPGRADEACK arrived
  logic l2_putm_whole[L2_IDS];
  logic putm_half;
  logic [LK_L2_ID_W-1:0] putm_id;
  logic [LK_LINE_W-1:0] putm_line;
  logic ackdata_half;
  logic [7:0] snoops_open;
  logic [31:0] cycle;

  // HANDSHAKES
  wire [LK_TID_W+LK_VPN_W+LK_SATP_W-1:0] ptw_req_payload = {
    ptw_req_thread, ptw_req_vpn, ptw_req_satp
  };
  // Fields that do not apply to the message are left out, because they may hold X.
  wire l2_req_putm = l2_req_opcode == LK_L2_PUTM;
  wire [LK_L2_REQ_W+LK_L2_ID_W+LK_LINE_W+LK_BEAT_W+LK_REFILL_W-1:0] l2_req_payload = {
    l2_req_opcode,
    l2_req_id,
    l2_req_line,
    l2_req_beat,
    l2_req_putm ? l2_req_data : {LK_REFILL_W{1'b0}}
  };
  wire snp_rsp_grantack = snp_rsp_opcode == LK_SNPRSP_GRANTACK;
  wire snp_rsp_ackdata = snp_rsp_opcode == LK_SNPRSP_ACKDATA;
  wire [LK_SNPRSP_W+LK_L2_ID_W+LK_BEAT_W+LK_REFILL_W-1:0] snp_rsp_payload = {
    snp_rsp_opcode,
    snp_rsp_grantack ? snp_rsp_id : {LK_L2_ID_W{1'b0}},
    snp_rsp_ackdata ? snp_rsp_beat : {LK_BEAT_W{1'b0}},
    snp_rsp_ackdata ? snp_rsp_data : {LK_REFILL_W{1'b0}}
  };
  wire [LK_SNP_W+LK_LINE_W-1:0] snp_payload = {snp_opcode, snp_line};

  // A request waiting at the edge must be offered again, unchanged.
  logic ptw_req_wait_q;
  logic l2_req_wait_q;
  logic snp_rsp_wait_q;
  logic snp_wait_q;
  logic [$bits(ptw_req_payload)-1:0] ptw_req_payload_q;
  logic [$bits(l2_req_payload)-1:0] l2_req_payload_q;
  logic [$bits(snp_rsp_payload)-1:0] snp_rsp_payload_q;
  logic [$bits(snp_payload)-1:0] snp_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptw_req_wait_q <= 1'b0;
      l2_req_wait_q <= 1'b0;
      snp_rsp_wait_q <= 1'b0;
      snp_wait_q <= 1'b0;
      ptw_req_payload_q <= '0;
      l2_req_payload_q <= '0;
      snp_rsp_payload_q <= '0;
      snp_payload_q <= '0;
    end else begin
      ptw_req_wait_q <= ptw_req_valid && !ptw_req_ready;
      l2_req_wait_q <= l2_req_valid && !l2_req_ready;
      snp_rsp_wait_q <= snp_rsp_valid && !snp_rsp_ready;
      snp_wait_q <= snp_valid && !snp_ready;
      ptw_req_payload_q <= ptw_req_payload;
      l2_req_payload_q <= l2_req_payload;
      snp_rsp_payload_q <= snp_rsp_payload;
      snp_payload_q <= snp_payload;
    end
  end

  wire ptw_req_moved = ptw_req_wait_q && !(ptw_req_valid && ptw_req_payload == ptw_req_payload_q);
  wire l2_req_moved = l2_req_wait_q && !(l2_req_valid && l2_req_payload == l2_req_payload_q);
  wire snp_rsp_moved = snp_rsp_wait_q && !(snp_rsp_valid && snp_rsp_payload == snp_rsp_payload_q);
  wire snp_moved = snp_wait_q && !(snp_valid && snp_payload == snp_payload_q);

  // FWD_SQ and pred_sq name an older store-kind op of the thread. A committed store
  // that leaves after a load's stage 2 selected it still counts for LATE cycles after
  // its entry is allocated again.
  localparam logic [31:0] LATE = 32'd3;

  function automatic logic older_store(input logic [LK_SQ_IDX_W-1:0] sq,
                                       input logic [LK_TID_W-1:0] thread,
                                       input logic [LK_ROB_W-1:0] rob);
    if (sq_used[sq] && sq_thread[sq] == thread && (sq_committed[sq] || (sq_held[sq] && older(
            sq_rob[sq], rob
        )))) begin
      return 1'b1;
    end
    return sq_prev_committed[sq] && sq_prev_thread[sq] == thread && cycle - sq_alloc_cycle[sq] <= LATE;
  endfunction

  // CHECKS OF THE CURRENT CYCLE
  logic core_alloc_limit_bad;
  logic core_alloc_order_bad;
  logic core_alloc_fields_bad;
  logic core_rob_window_bad;
  logic core_issue_load_bad;
  logic core_issue_store_bad;
  logic core_commit_limit_bad;
  logic core_commit_order_bad;
  logic core_commit_done_bad;
  logic core_commit_ordered_bad;
  logic core_flush_quiet_bad;
  logic core_flush_range_bad;
  logic core_discarded_bad;
  logic core_priv_bad;
  logic ptw_rsp_match_bad;
  logic l2_rsp_match_bad;
  logic l2_snoop_window_bad;
  logic lsu_alloc_index_bad;
  logic lsu_pred_bad;
  logic lsu_wb_cycle_bad;
  logic lsu_wb_final_bad;
  logic lsu_wb_fields_bad;
  logic lsu_stc_once_bad;
  logic lsu_ord_once_bad;
  logic lsu_viol_target_bad;
  logic lsu_discard_silent_bad;
  logic lsu_ptw_one_bad;
  logic lsu_l2_ids_bad;
  logic lsu_grantack_bad;
  logic lsu_snp_order_bad;

  always_comb begin
    int loads;
    int stores;
    int thread;
    int lane_seen[LK_THREADS];
    logic [LK_ROB_W-1:0] previous[LK_THREADS];
    logic previous_valid[LK_THREADS];
    logic blocked[LK_THREADS];
    logic [LK_LQ_CNT_W:0] new_loads[LK_THREADS];
    logic [LK_SQ_CNT_W:0] new_stores[LK_THREADS];
    logic [OP_W-1:0] op;
    logic [LK_ROB_W-1:0] rob;
    logic [LK_ROB_W-1:0] tail_rob;
    logic [LK_ROB_W-1:0] oldest_rob;
    logic [LK_LQ_IDX_W-1:0] lq;
    logic [LK_SQ_IDX_W-1:0] sq;
    logic [LK_KIND_W-1:0] kind;
    logic [LK_L2_ID_W-1:0] id;
    logic [LK_ROB_W-1:0] distance;

    core_alloc_limit_bad = 1'b0;
    core_alloc_order_bad = 1'b0;
    core_alloc_fields_bad = 1'b0;
    core_rob_window_bad = 1'b0;
    core_issue_load_bad = 1'b0;
    core_issue_store_bad = 1'b0;
    core_commit_limit_bad = 1'b0;
    core_commit_order_bad = 1'b0;
    core_commit_done_bad = 1'b0;
    core_commit_ordered_bad = 1'b0;
    core_flush_quiet_bad = 1'b0;
    core_flush_range_bad = 1'b0;
    core_discarded_bad = 1'b0;
    core_priv_bad = 1'b0;
    ptw_rsp_match_bad = 1'b0;
    l2_rsp_match_bad = 1'b0;
    l2_snoop_window_bad = 1'b0;
    lsu_alloc_index_bad = 1'b0;
    lsu_pred_bad = 1'b0;
    lsu_wb_cycle_bad = 1'b0;
    lsu_wb_final_bad = 1'b0;
    lsu_wb_fields_bad = 1'b0;
    lsu_stc_once_bad = 1'b0;
    lsu_ord_once_bad = 1'b0;
    lsu_viol_target_bad = 1'b0;
    lsu_discard_silent_bad = 1'b0;
    lsu_ptw_one_bad = 1'b0;
    lsu_l2_ids_bad = 1'b0;
    lsu_grantack_bad = 1'b0;
    lsu_snp_order_bad = 1'b0;

    // ALLOCATION
    loads = 0;
    stores = 0;
    for (int t = 0; t < LK_THREADS; t++) begin
      previous_valid[t] = po_count[t] != 0;
      tail_rob = po_rob[po_slot(t, po_head[t], int'(po_count[t])-1)];
      previous[t] = tail_rob;
      new_loads[t] = '0;
      new_stores[t] = '0;
    end
    for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
      kind = alloc_kind[lane*LK_KIND_W+:LK_KIND_W];
      rob = alloc_rob[lane*LK_ROB_W+:LK_ROB_W];
      thread = int'(alloc_thread[lane]);
      if (alloc_valid[lane]) begin
        if (kind == LK_KIND_LOAD) loads++;
        else stores++;
        if (kind > LK_KIND_AMO) core_alloc_fields_bad = 1'b1;
        if (kind == LK_KIND_AMO && alloc_amo_op[lane*LK_AMO_OP_W+:LK_AMO_OP_W] > LK_AMO_MAXU) begin
          core_alloc_fields_bad = 1'b1;
        end
        if ((alloc_aq[lane] || alloc_rl[lane]) &&
            !(kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO)) begin
          core_alloc_fields_bad = 1'b1;
        end
      end
      if (alloc_xfer[lane]) begin
        if (previous_valid[thread] && !older(previous[thread], rob)) core_alloc_order_bad = 1'b1;
        previous[thread] = rob;
        previous_valid[thread] = 1'b1;
        if (po_count[thread] != 0) begin
          oldest_rob = po_rob[thread*ROBS+int'(po_head[thread])];
          distance   = rob - oldest_rob;
          if (distance >= LK_ROB_WINDOW) core_rob_window_bad = 1'b1;
        end
        if (kind == LK_KIND_LOAD) begin
          lq = alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W];
          new_loads[thread] = new_loads[thread] + 1'b1;
          if (int'(lq) >= LQ_ENTRIES || lq_held[lq]) lsu_alloc_index_bad = 1'b1;
          for (int other = 0; other < lane; other++) begin
            if (alloc_xfer[other] && alloc_kind[other*LK_KIND_W+:LK_KIND_W] == LK_KIND_LOAD &&
                alloc_lq[other*LK_LQ_IDX_W+:LK_LQ_IDX_W] == lq) begin
              lsu_alloc_index_bad = 1'b1;
            end
          end
        end else begin
          sq = alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W];
          new_stores[thread] = new_stores[thread] + 1'b1;
          if (int'(sq) >= SQ_ENTRIES || sq_held[sq]) lsu_alloc_index_bad = 1'b1;
          for (int other = 0; other < lane; other++) begin
            if (alloc_xfer[other] && alloc_kind[other*LK_KIND_W+:LK_KIND_W] != LK_KIND_LOAD &&
                alloc_sq[other*LK_SQ_IDX_W+:LK_SQ_IDX_W] == sq) begin
              lsu_alloc_index_bad = 1'b1;
            end
          end
        end
      end
    end
    if (loads > LK_ALLOC_LOADS_MAX || stores > LK_ALLOC_STORES_MAX) core_alloc_limit_bad = 1'b1;
    for (int t = 0; t < LK_THREADS; t++) begin
      if (int'(lq_count[t]) + int'(new_loads[t]) > LK_LQ_CAP) lsu_alloc_index_bad = 1'b1;
      if (int'(sq_count[t]) + int'(new_stores[t]) > LK_SQ_CAP) lsu_alloc_index_bad = 1'b1;
    end

    // PREDICTION
    for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
      sq = pred_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W];
      op = op_of(pred_thread_q[lane], pred_rob_q[lane]);
      if (pred_valid[lane]) begin
        if (!pred_load_q[lane]) begin
          lsu_pred_bad = 1'b1;
        end else if (op_live[op] && !(flush_valid && flush_thread == pred_thread_q[lane])) begin
          if (!older_store(sq, pred_thread_q[lane], pred_rob_q[lane])) lsu_pred_bad = 1'b1;
        end
      end
    end

    // LOAD ISSUE
    for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
      lq = ld_lq[pipe*LK_LQ_IDX_W+:LK_LQ_IDX_W];
      if (ld_xfer[pipe]) begin
        op = op_of(lq_thread[lq], lq_rob[lq]);
        if (!lq_held[lq] && lq_used[lq] && op_discarded[op] && lq_thread[lq] == ld_thread[pipe]) begin
          core_discarded_bad = 1'b1;
        end else if (!lq_held[lq] || lq_thread[lq] != ld_thread[pipe] || op_issued[op]) begin
          core_issue_load_bad = 1'b1;
        end
        if (pipe == 1 && ld_xfer[0] && ld_lq[0+:LK_LQ_IDX_W] == lq) core_issue_load_bad = 1'b1;
      end
    end

    // STORE ISSUE
    if (sta_xfer) begin
      op   = op_of(sq_thread[sta_sq], sq_rob[sta_sq]);
      kind = op_kind[op];
      if (!sq_held[sta_sq] && sq_used[sta_sq] && op_discarded[op] && sq_thread[sta_sq] == sta_thread) begin
        core_discarded_bad = 1'b1;
      end else if (!sq_held[sta_sq] || sq_thread[sta_sq] != sta_thread || op_sta[op] ||
                   kind == LK_KIND_FENCE || kind == LK_KIND_LOAD) begin
        core_issue_store_bad = 1'b1;
      end
      if ((kind == LK_KIND_LR || kind == LK_KIND_SC || kind == LK_KIND_AMO) &&
          !(sta_size == LK_SIZE_WORD || sta_size == LK_SIZE_DOUBLE)) begin
        core_issue_store_bad = 1'b1;
      end
    end
    if (std_xfer) begin
      op   = op_of(sq_thread[std_sq], sq_rob[std_sq]);
      kind = op_kind[op];
      if (!sq_held[std_sq] && sq_used[std_sq] && op_discarded[op] && sq_thread[std_sq] == std_thread) begin
        core_discarded_bad = 1'b1;
      end else if (!sq_held[std_sq] || sq_thread[std_sq] != std_thread || op_std[op] ||
                   !(kind == LK_KIND_STORE || kind == LK_KIND_SC || kind == LK_KIND_AMO)) begin
        core_issue_store_bad = 1'b1;
      end
    end

    // COMMIT
    loads  = 0;
    stores = 0;
    for (int t = 0; t < LK_THREADS; t++) begin
      lane_seen[t] = 0;
      blocked[t]   = ord_count[t] != 0;
    end
    for (int lane = 0; lane < LK_CMT_LANES; lane++) begin
      kind = cmt_kind[lane*LK_KIND_W+:LK_KIND_W];
      rob = cmt_rob[lane*LK_ROB_W+:LK_ROB_W];
      thread = int'(cmt_thread[lane]);
      op = op_of(cmt_thread[lane], rob);
      if (cmt_valid[lane]) begin
        if (kind == LK_KIND_LOAD) loads++;
        else stores++;
        if (!op_live[op] && op_discarded[op]) begin
          core_discarded_bad = 1'b1;
        end else if (int'(po_count[thread]) <= lane_seen[thread] || po_rob[po_slot(
                thread, po_head[thread], lane_seen[thread]
            )] != rob || !op_live[op] || op_kind[op] != kind) begin
          core_commit_order_bad = 1'b1;
        end
        if (op_live[op]) begin
          if (op_except[op]) core_commit_done_bad = 1'b1;
          if (kind == LK_KIND_LOAD && !(op_final[op] && op_final_ok[op]))
            core_commit_done_bad = 1'b1;
          if (kind != LK_KIND_LOAD && kind != LK_KIND_FENCE && !op_stc[op])
            core_commit_done_bad = 1'b1;
          if ((kind == LK_KIND_STORE || kind == LK_KIND_SC || kind == LK_KIND_AMO) && !op_std[op]) begin
            core_commit_done_bad = 1'b1;
          end
        end
        if (blocked[thread]) core_commit_ordered_bad = 1'b1;
        if (ordered_kind(kind)) blocked[thread] = 1'b1;
        lane_seen[thread]++;
      end
    end
    if (loads > LK_CMT_LOADS_MAX || stores > 1) core_commit_limit_bad = 1'b1;

    // FLUSH
    if (flush_valid) begin
      for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
        if (alloc_valid[lane] && alloc_thread[lane] == flush_thread) core_flush_quiet_bad = 1'b1;
        if (cmt_valid[lane] && cmt_thread[lane] == flush_thread) core_flush_quiet_bad = 1'b1;
      end
      for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
        if (ld_valid[pipe] && ld_thread[pipe] == flush_thread) core_flush_quiet_bad = 1'b1;
      end
      if (sta_valid && sta_thread == flush_thread) core_flush_quiet_bad = 1'b1;
      if (std_valid && std_thread == flush_thread) core_flush_quiet_bad = 1'b1;
      // Committed ops count as older than every uncommitted op, so a flush at or after the
      // thread's oldest uncommitted op never reaches one, whatever the ids.
      oldest_rob = po_rob[po_slot(int'(flush_thread), po_head[flush_thread], 0)];
      if (last_commit_near[flush_thread] && !older(last_commit[flush_thread], flush_rob)) begin
        if (po_count[flush_thread] == 0 || !at_or_after(flush_rob, oldest_rob)) begin
          core_flush_range_bad = 1'b1;
        end
      end
    end

    for (int t = 0; t < LK_THREADS; t++) begin
      if (xlat_priv[t*LK_PRIV_W+:LK_PRIV_W] == 2'd2) core_priv_bad = 1'b1;
    end

    // WRITEBACK
    for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
      lq  = wb_lq[pipe*LK_LQ_IDX_W+:LK_LQ_IDX_W];
      rob = wb_rob[pipe*LK_ROB_W+:LK_ROB_W];
      op  = op_of(wb_thread[pipe], rob);
      if (exp_valid[pipe][0] &&
          !(wb_valid[pipe] && wb_thread[pipe] == exp_thread[pipe][0] && lq == exp_lq[pipe][0] &&
            rob == exp_rob[pipe][0])) begin
        lsu_wb_cycle_bad = 1'b1;
      end
      if (wb_valid[pipe]) begin
        if (!op_live[op] && op_discarded[op]) begin
          lsu_discard_silent_bad = 1'b1;
        end else if (!op_live[op] || op_kind[op] != LK_KIND_LOAD || !lq_held[lq] ||
                     lq_thread[lq] != wb_thread[pipe] || lq_rob[lq] != rob) begin
          lsu_wb_fields_bad = 1'b1;
        end else begin
          if (op_final[op]) lsu_wb_final_bad = 1'b1;
          if (wb_outcome[pipe*LK_OUTCOME_W+:LK_OUTCOME_W] > LK_OUT_EXCEPT) lsu_wb_fields_bad = 1'b1;
          if (wb_outcome[pipe*LK_OUTCOME_W+:LK_OUTCOME_W] == LK_OUT_FWD_SQ) begin
            sq = wb_fwd_sq[pipe*LK_SQ_IDX_W+:LK_SQ_IDX_W];
            if (!older_store(sq, wb_thread[pipe], rob)) lsu_wb_fields_bad = 1'b1;
          end
        end
      end
    end
    if (wb_valid == 2'b11 && wb_thread[0] == wb_thread[1] && wb_rob[0+:LK_ROB_W] == wb_rob[LK_ROB_W+:LK_ROB_W] &&
        wb_outcome[0+:LK_OUTCOME_W] != LK_OUT_REPLAY && wb_outcome[LK_OUTCOME_W+:LK_OUTCOME_W] != LK_OUT_REPLAY) begin
      lsu_wb_final_bad = 1'b1;
    end

    // STORE COMPLETE
    if (stc_valid) begin
      op = op_of(stc_thread, stc_rob);
      if (!op_live[op] && op_discarded[op]) begin
        lsu_discard_silent_bad = 1'b1;
      end else if (!op_live[op] || !op_sta[op] || op_stc[op] || op_sq[op] != stc_sq ||
                   cycle - op_sta_cycle[op] < 32'd4) begin
        lsu_stc_once_bad = 1'b1;
      end
    end

    // ORDERED COMPLETION
    if (ord_valid && !ord_pending[op_of(ord_thread, ord_rob)]) lsu_ord_once_bad = 1'b1;

    // VIOLATION
    if (viol_valid) begin
      op = op_of(viol_thread, viol_rob);
      if (!op_live[op] && op_discarded[op]) begin
        lsu_discard_silent_bad = 1'b1;
      end else if (!op_live[op] || op_kind[op] != LK_KIND_LOAD || op_pc[op] != viol_pc) begin
        lsu_viol_target_bad = 1'b1;
      end
    end

    // WALKER
    if (ptw_rsp_valid && (!walk_open[ptw_rsp_thread] || ptw_rsp_fault == 2'd3))
      ptw_rsp_match_bad = 1'b1;
    if (ptw_xfer && walk_open[ptw_req_thread] && !(ptw_rsp_valid && ptw_rsp_thread == ptw_req_thread)) begin
      lsu_ptw_one_bad = 1'b1;
    end

    // L2 RESPONSES
    if (l2_rsp_valid) begin
      id = l2_rsp_id;
      if (int'(id) >= L2_IDS || !l2_open[id]) begin
        l2_rsp_match_bad = 1'b1;
      end else begin
        case (l2_rsp_opcode)
          LK_L2_DATA: begin
            if (l2_opcode[id] == LK_L2_PUTM || l2_granted[id] || l2_data_seen[id] != l2_rsp_beat[0]) begin
              l2_rsp_match_bad = 1'b1;
            end
            if (l2_opcode[id] == LK_L2_GETS ? !(l2_rsp_grant == LK_MESI_S || l2_rsp_grant == LK_MESI_E) :
                l2_rsp_grant != LK_MESI_M) begin
              l2_rsp_match_bad = 1'b1;
            end
          end
          LK_L2_UPGRADEACK: begin
            if (l2_opcode[id] != LK_L2_UPGRADE || l2_granted[id] || l2_data_seen[id])
              l2_rsp_match_bad = 1'b1;
          end
          LK_L2_PUTACK: begin
            if (l2_opcode[id] != LK_L2_PUTM || !l2_putm_whole[id]) l2_rsp_match_bad = 1'b1;
          end
          default: l2_rsp_match_bad = 1'b1;
        endcase
      end
    end

    // SNOOP WINDOW
    if (snp_valid) begin
      for (int slot = 0; slot < LK_MSHRS; slot++) begin
        if (l2_open[slot] && (l2_data_seen[slot] || l2_granted[slot]) && l2_line[slot] == snp_line) begin
          l2_snoop_window_bad = 1'b1;
        end
      end
    end

    // L2 REQUESTS
    if (l2_req_xfer) begin
      id = l2_req_id;
      if (putm_half) begin
        if (l2_req_opcode != LK_L2_PUTM || l2_req_beat != 1'b1 || id != putm_id || l2_req_line != putm_line) begin
          lsu_l2_ids_bad = 1'b1;
        end
      end else begin
        if (l2_req_beat != 1'b0) lsu_l2_ids_bad = 1'b1;
        if (l2_req_opcode == LK_L2_PUTM ? (int'(id) < LK_MSHRS || int'(id) >= L2_IDS) : int'(id) >= LK_MSHRS) begin
          lsu_l2_ids_bad = 1'b1;
        end else if (l2_open[id] && !(snp_rsp_xfer && snp_rsp_opcode == LK_SNPRSP_GRANTACK && snp_rsp_id == id) &&
                     !(l2_rsp_valid && l2_rsp_opcode == LK_L2_PUTACK && l2_rsp_id == id)) begin
          lsu_l2_ids_bad = 1'b1;
        end
        for (int slot = 0; slot < L2_IDS; slot++) begin
          if (l2_open[slot] && l2_line[slot] == l2_req_line && (slot >= LK_MSHRS) == (l2_req_opcode == LK_L2_PUTM) &&
              slot != int'(id)) begin
            lsu_l2_ids_bad = 1'b1;
          end
        end
      end
    end
    if (snp_rsp_xfer) begin
      if (ackdata_half && !(snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b1))
        lsu_l2_ids_bad = 1'b1;
      if (!ackdata_half && snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b1)
        lsu_l2_ids_bad = 1'b1;
      if (snp_rsp_opcode == LK_SNPRSP_GRANTACK) begin
        id = snp_rsp_id;
        if (int'(id) >= LK_MSHRS || !l2_open[id] || !l2_granted[id]) lsu_grantack_bad = 1'b1;
      end else if (!(snp_rsp_ackdata && snp_rsp_beat == 1'b1) && snoops_open == 8'd0) begin
        lsu_snp_order_bad = 1'b1;
      end
      if (snp_rsp_opcode > LK_SNPRSP_GRANTACK) lsu_snp_order_bad = 1'b1;
    end
  end

  // BOOKKEEPING
  // The tables are updated in port order within one edge, so the code below uses
  // blocking assignments. Nothing outside this checker reads them.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    logic [OP_W-1:0] op;
    logic [LK_ROB_W-1:0] rob;
    logic [LK_ROB_W-1:0] tail_rob;
    logic [LK_KIND_W-1:0] kind;
    logic [LK_LQ_IDX_W-1:0] lq;
    logic [LK_SQ_IDX_W-1:0] sq;
    logic [LK_L2_ID_W-1:0] id;
    logic [LK_ROB_W-1:0] cut[LK_THREADS];
    logic cut_valid[LK_THREADS];
    logic split;
    logic [3:0] low_end;
    int thread;

    if (!rst_n) begin
      for (int entry = 0; entry < OPS; entry++) begin
        op_live[entry] = 1'b0;
        op_discarded[entry] = 1'b0;
        op_kind[entry] = '0;
        op_lq[entry] = '0;
        op_sq[entry] = '0;
        op_pc[entry] = '0;
        op_issued[entry] = 1'b0;
        op_final[entry] = 1'b0;
        op_final_ok[entry] = 1'b0;
        op_except[entry] = 1'b0;
        op_sta[entry] = 1'b0;
        op_std[entry] = 1'b0;
        op_stc[entry] = 1'b0;
        op_sta_cycle[entry] = '0;
        ord_pending[entry] = 1'b0;
        po_rob[entry] = '0;
      end
      for (int entry = 0; entry < LQ_SLOTS; entry++) begin
        lq_held[entry] = 1'b0;
        lq_thread[entry] = '0;
        lq_rob[entry] = '0;
        lq_used[entry] = 1'b0;
      end
      for (int entry = 0; entry < SQ_SLOTS; entry++) begin
        sq_held[entry] = 1'b0;
        sq_committed[entry] = 1'b0;
        sq_thread[entry] = '0;
        sq_rob[entry] = '0;
        sq_used[entry] = 1'b0;
        sq_prev_committed[entry] = 1'b0;
        sq_prev_thread[entry] = '0;
        sq_alloc_cycle[entry] = '0;
      end
      for (int t = 0; t < LK_THREADS; t++) begin
        ord_count[t] = '0;
        lq_count[t] = '0;
        sq_count[t] = '0;
        po_head[t] = '0;
        po_count[t] = '0;
        last_commit[t] = '0;
        last_commit_near[t] = 1'b0;
        walk_open[t] = 1'b0;
      end
      for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
        for (int slot = 0; slot < WB_DEPTH; slot++) begin
          exp_valid[pipe][slot] = 1'b0;
          exp_thread[pipe][slot] = '0;
          exp_lq[pipe][slot] = '0;
          exp_rob[pipe][slot] = '0;
        end
      end
      for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
        pred_load_q[lane] = 1'b0;
        pred_thread_q[lane] = '0;
        pred_rob_q[lane] = '0;
      end
      for (int slot = 0; slot < L2_IDS; slot++) begin
        l2_open[slot] = 1'b0;
        l2_opcode[slot] = '0;
        l2_line[slot] = '0;
        l2_data_seen[slot] = 1'b0;
        l2_granted[slot] = 1'b0;
        l2_putm_whole[slot] = 1'b0;
      end
      putm_half = 1'b0;
      putm_id = '0;
      putm_line = '0;
      ackdata_half = 1'b0;
      snoops_open = '0;
      cycle = '0;
    end else begin
      // Results of the cycle
      for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
        op   = op_of(wb_thread[pipe], wb_rob[pipe*LK_ROB_W+:LK_ROB_W]);
        kind = wb_outcome[pipe*LK_OUTCOME_W+:LK_OUTCOME_W];
        if (wb_valid[pipe] && op_live[op] && kind != LK_OUT_REPLAY) begin
          op_final[op] = 1'b1;
          op_final_ok[op] = kind == LK_OUT_HIT || kind == LK_OUT_FWD_SQ || kind == LK_OUT_FWD_SB;
          if (kind == LK_OUT_EXCEPT) op_except[op] = 1'b1;
        end
      end
      if (stc_valid && op_live[op_of(stc_thread, stc_rob)]) begin
        op_stc[op_of(stc_thread, stc_rob)] = 1'b1;
        if (stc_except) op_except[op_of(stc_thread, stc_rob)] = 1'b1;
      end
      if (ord_valid && ord_pending[op_of(ord_thread, ord_rob)]) begin
        ord_pending[op_of(ord_thread, ord_rob)] = 1'b0;
        ord_count[ord_thread] = ord_count[ord_thread] - 1'b1;
      end

      // Issue
      for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
        lq = ld_lq[pipe*LK_LQ_IDX_W+:LK_LQ_IDX_W];
        if (ld_xfer[pipe] && lq_held[lq]) op_issued[op_of(lq_thread[lq], lq_rob[lq])] = 1'b1;
      end
      if (sta_xfer && sq_held[sta_sq]) begin
        op_sta[op_of(sq_thread[sta_sq], sq_rob[sta_sq])] = 1'b1;
        op_sta_cycle[op_of(sq_thread[sta_sq], sq_rob[sta_sq])] = cycle;
      end
      if (std_xfer && sq_held[std_sq]) op_std[op_of(sq_thread[std_sq], sq_rob[std_sq])] = 1'b1;

      // Commit, oldest first
      for (int lane = 0; lane < LK_CMT_LANES; lane++) begin
        thread = int'(cmt_thread[lane]);
        rob = cmt_rob[lane*LK_ROB_W+:LK_ROB_W];
        op = op_of(cmt_thread[lane], rob);
        if (cmt_valid[lane] && op_live[op]) begin
          op_live[op] = 1'b0;
          if (po_count[thread] != 0 && po_rob[thread*ROBS+int'(po_head[thread])] == rob) begin
            po_head[thread]  = po_head[thread] + 1'b1;
            po_count[thread] = po_count[thread] - 1'b1;
          end
          if (op_kind[op] == LK_KIND_LOAD) begin
            lq_held[op_lq[op]] = 1'b0;
            lq_count[thread]   = lq_count[thread] - 1'b1;
          end else begin
            sq_held[op_sq[op]] = 1'b0;
            sq_committed[op_sq[op]] = 1'b1;
            sq_count[thread] = sq_count[thread] - 1'b1;
          end
          if (ordered_kind(op_kind[op])) begin
            ord_pending[op]   = 1'b1;
            ord_count[thread] = ord_count[thread] + 1'b1;
          end
          last_commit[thread] = rob;
          last_commit_near[thread] = 1'b1;
        end
      end

      // Allocation, in lane order
      for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
        thread = int'(alloc_thread[lane]);
        rob = alloc_rob[lane*LK_ROB_W+:LK_ROB_W];
        op = op_of(alloc_thread[lane], rob);
        kind = alloc_kind[lane*LK_KIND_W+:LK_KIND_W];
        if (alloc_xfer[lane]) begin
          if (!older(last_commit[thread], rob)) last_commit_near[thread] = 1'b0;
          op_live[op] = 1'b1;
          op_discarded[op] = 1'b0;
          op_kind[op] = kind;
          op_pc[op] = alloc_pc[lane*LK_PC_W+:LK_PC_W];
          op_issued[op] = 1'b0;
          op_final[op] = 1'b0;
          op_final_ok[op] = 1'b0;
          op_except[op] = 1'b0;
          op_sta[op] = 1'b0;
          op_std[op] = 1'b0;
          op_stc[op] = 1'b0;
          if (kind == LK_KIND_LOAD) begin
            lq = alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W];
            op_lq[op] = lq;
            lq_held[lq] = 1'b1;
            lq_used[lq] = 1'b1;
            lq_thread[lq] = alloc_thread[lane];
            lq_rob[lq] = rob;
            lq_count[thread] = lq_count[thread] + 1'b1;
          end else begin
            sq = alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W];
            op_sq[op] = sq;
            sq_prev_committed[sq] = sq_used[sq] && sq_committed[sq];
            sq_prev_thread[sq] = sq_thread[sq];
            sq_alloc_cycle[sq] = cycle;
            sq_held[sq] = 1'b1;
            sq_committed[sq] = 1'b0;
            sq_used[sq] = 1'b1;
            sq_thread[sq] = alloc_thread[lane];
            sq_rob[sq] = rob;
            sq_count[thread] = sq_count[thread] + 1'b1;
          end
          po_rob[po_slot(thread, po_head[thread], int'(po_count[thread]))] = rob;
          po_count[thread] = po_count[thread] + 1'b1;
        end
      end

      // Flush and violation drop every live op at or after the older cut
      for (int t = 0; t < LK_THREADS; t++) begin
        cut_valid[t] = 1'b0;
        cut[t] = '0;
        if (viol_valid && int'(viol_thread) == t) begin
          cut_valid[t] = 1'b1;
          cut[t] = viol_rob;
        end
        if (flush_valid && int'(flush_thread) == t && (!cut_valid[t] || older(
                flush_rob, cut[t]
            ))) begin
          cut_valid[t] = 1'b1;
          cut[t] = flush_rob;
        end
        if (cut_valid[t]) begin
          for (int step = 0; step < ROBS; step++) begin
            tail_rob = po_rob[po_slot(t, po_head[t], int'(po_count[t])-1)];
            if (po_count[t] != 0 && at_or_after(tail_rob, cut[t])) begin
              op = op_of(LK_TID_W'(t), tail_rob);
              op_live[op] = 1'b0;
              op_discarded[op] = 1'b1;
              if (op_kind[op] == LK_KIND_LOAD) begin
                lq_held[op_lq[op]] = 1'b0;
                lq_count[t] = lq_count[t] - 1'b1;
              end else begin
                sq_held[op_sq[op]] = 1'b0;
                sq_count[t] = sq_count[t] - 1'b1;
              end
              po_count[t] = po_count[t] - 1'b1;
            end
          end
        end
      end

      // Expected writebacks advance, lose the discarded and gain this cycle's issues
      for (int pipe = 0; pipe < LK_LD_PIPES; pipe++) begin
        for (int slot = 0; slot < WB_DEPTH - 1; slot++) begin
          exp_valid[pipe][slot] = exp_valid[pipe][slot+1] &&
              op_live[op_of(exp_thread[pipe][slot+1], exp_rob[pipe][slot+1])];
          exp_thread[pipe][slot] = exp_thread[pipe][slot+1];
          exp_lq[pipe][slot] = exp_lq[pipe][slot+1];
          exp_rob[pipe][slot] = exp_rob[pipe][slot+1];
        end
        exp_valid[pipe][WB_DEPTH-1] = 1'b0;
        lq = ld_lq[pipe*LK_LQ_IDX_W+:LK_LQ_IDX_W];
        low_end = {1'b0, ld_base[pipe*LK_XLEN+:3] + ld_offset[pipe*LK_OFFSET_W+:3]} +
            (4'd1 << ld_size[pipe*LK_SIZE_W+:LK_SIZE_W]);
        split = low_end > 4'd8;
        if (ld_xfer[pipe] && lq_held[lq] && lq_thread[lq] == ld_thread[pipe]) begin
          exp_valid[pipe][split?3 : 2] = 1'b1;
          exp_thread[pipe][split?3 : 2] = ld_thread[pipe];
          exp_lq[pipe][split?3 : 2] = lq;
          exp_rob[pipe][split?3 : 2] = lq_rob[lq];
        end
      end

      // Loads allocated this cycle, for the prediction of the next
      for (int lane = 0; lane < LK_ALLOC_LANES; lane++) begin
        pred_load_q[lane] = alloc_xfer[lane] && alloc_kind[lane*LK_KIND_W+:LK_KIND_W] == LK_KIND_LOAD;
        pred_thread_q[lane] = alloc_thread[lane];
        pred_rob_q[lane] = alloc_rob[lane*LK_ROB_W+:LK_ROB_W];
      end

      // Walks
      if (ptw_rsp_valid) walk_open[ptw_rsp_thread] = 1'b0;
      if (ptw_xfer) walk_open[ptw_req_thread] = 1'b1;

      // L2 responses
      if (l2_rsp_valid && int'(l2_rsp_id) < L2_IDS) begin
        id = l2_rsp_id;
        case (l2_rsp_opcode)
          LK_L2_DATA: begin
            if (l2_rsp_beat == 1'b0) l2_data_seen[id] = 1'b1;
            else l2_granted[id] = 1'b1;
          end
          LK_L2_UPGRADEACK: l2_granted[id] = 1'b1;
          default: l2_open[id] = 1'b0;
        endcase
      end

      // Snoops and snoop responses
      if (snp_rsp_xfer) begin
        if (snp_rsp_opcode == LK_SNPRSP_GRANTACK) begin
          if (int'(snp_rsp_id) < L2_IDS) begin
            l2_open[snp_rsp_id] = 1'b0;
            l2_data_seen[snp_rsp_id] = 1'b0;
            l2_granted[snp_rsp_id] = 1'b0;
          end
          ackdata_half = 1'b0;
        end else if (snp_rsp_opcode == LK_SNPRSP_ACKDATA && snp_rsp_beat == 1'b0) begin
          ackdata_half = 1'b1;
        end else begin
          ackdata_half = 1'b0;
          if (snoops_open != 8'd0) snoops_open = snoops_open - 8'd1;
        end
      end
      if (snp_xfer) snoops_open = snoops_open + 8'd1;

      // L2 requests
      if (l2_req_xfer) begin
        id = l2_req_id;
        if (putm_half) begin
          putm_half = 1'b0;
          if (int'(putm_id) < L2_IDS) l2_putm_whole[putm_id] = 1'b1;
        end else if (int'(id) < L2_IDS) begin
          l2_open[id] = 1'b1;
          l2_opcode[id] = l2_req_opcode;
          l2_line[id] = l2_req_line;
          l2_data_seen[id] = 1'b0;
          l2_granted[id] = 1'b0;
          l2_putm_whole[id] = 1'b0;
          if (l2_req_opcode == LK_L2_PUTM) begin
            putm_half = 1'b1;
            putm_id   = id;
            putm_line = l2_req_line;
          end
        end
      end

      cycle = cycle + 32'd1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // RULES FOR THE CORE
  core_alloc_limit :
  assert property (@(posedge clk) disable iff (checks_off) !core_alloc_limit_bad)
  else $error("core_alloc_limit: more than three loads or one store-kind op on the alloc lanes");
  core_alloc_order :
  assert property (@(posedge clk) disable iff (checks_off) !core_alloc_order_bad)
  else $error("core_alloc_order: an allocated op is not younger than the ops allocated before it");
  core_alloc_fields :
  assert property (@(posedge clk) disable iff (checks_off) !core_alloc_fields_bad)
  else $error("core_alloc_fields: reserved kind or AMO operation, or aq or rl on a plain op");
  core_rob_window :
  assert property (@(posedge clk) disable iff (checks_off) !core_rob_window_bad)
  else $error("core_rob_window: an allocated ROB id lies 128 or more past the oldest live op");
  core_issue_load :
  assert property (@(posedge clk) disable iff (checks_off) !core_issue_load_bad)
  else $error("core_issue_load: a load issue names no live, unissued load entry of its thread");
  core_issue_store :
  assert property (@(posedge clk) disable iff (checks_off) !core_issue_store_bad)
  else
    $error("core_issue_store: sta or std names a wrong entry, repeats, or has a wrong atomic size");
  core_commit_limit :
  assert property (@(posedge clk) disable iff (checks_off) !core_commit_limit_bad)
  else $error("core_commit_limit: more than three loads or one store-kind op on the commit lanes");
  core_commit_order :
  assert property (@(posedge clk) disable iff (checks_off) !core_commit_order_bad)
  else
    $error(
        "core_commit_order: a commit lane does not name the oldest uncommitted op with its kind"
    );
  core_commit_done :
  assert property (@(posedge clk) disable iff (checks_off) !core_commit_done_bad)
  else $error("core_commit_done: an op is committed before its completion or after an exception");
  core_commit_ordered :
  assert property (@(posedge clk) disable iff (checks_off) !core_commit_ordered_bad)
  else $error("core_commit_ordered: a commit follows an ordered op before its ordered completion");
  core_flush_quiet :
  assert property (@(posedge clk) disable iff (checks_off) !core_flush_quiet_bad)
  else $error("core_flush_quiet: the flushed thread presents an alloc, issue or commit");
  core_flush_range :
  assert property (@(posedge clk) disable iff (checks_off) !core_flush_range_bad)
  else $error("core_flush_range: the flush reaches a committed op");
  core_discarded :
  assert property (@(posedge clk) disable iff (checks_off) !core_discarded_bad)
  else $error("core_discarded: an issue or commit names a discarded op");
  core_priv :
  assert property (@(posedge clk) disable iff (checks_off) !core_priv_bad)
  else $error("core_priv: xlat_priv is 2");
  core_reset_quiet :
  assert property (@(posedge clk) in_reset |-> cmt_valid == '0 && !flush_valid && !sfence_valid)
  else $error("core_reset_quiet: commit, flush or SFENCE.VMA before the first cycle after reset");

  // PARTNER RULES
  ptw_rsp_match :
  assert property (@(posedge clk) disable iff (checks_off) !ptw_rsp_match_bad)
  else $error("ptw_rsp_match: a walker response without an open walk, or fault code 3");
  l2_rsp_match :
  assert property (@(posedge clk) disable iff (checks_off) !l2_rsp_match_bad)
  else
    $error(
        "l2_rsp_match: response id %0d opcode %0d does not answer an open request",
        $sampled(
            l2_rsp_id
        ),
        $sampled(
            l2_rsp_opcode
        )
    );
  l2_snoop_window :
  assert property (@(posedge clk) disable iff (checks_off) !l2_snoop_window_bad)
  else
    $error("l2_snoop_window: snoop for line %h between its grant and GRANTACK", $sampled(snp_line));
  l2_snp_hold :
  assert property (@(posedge clk) disable iff (checks_off) !snp_moved)
  else $error("l2_snp_hold: a snoop changed or dropped before it was taken");
  partner_reset_quiet :
  assert property (@(posedge clk) in_reset |-> !l2_rsp_valid && !ptw_rsp_valid)
  else $error("partner_reset_quiet: an L2 or walker response before the first cycle after reset");

  // LSU RULES
  lsu_reset_outputs :
  assert property (@(posedge clk)
      (in_reset |-> alloc_ready == '0 && ld_ready == '0 && sta_ready == '0 && std_ready == '0 && !snp_ready &&
       pred_valid == '0 && wb_valid == '0 && !stc_valid && !ord_valid && !viol_valid && !ptw_req_valid &&
       !l2_req_valid && !snp_rsp_valid) and
      (first_cycle |-> &alloc_ready && &ld_ready && &sta_ready && &std_ready && snp_ready))
  else
    $error(
        "lsu_reset_outputs: a ready or output valid is high in reset, or a ready is low in the first cycle after it"
    );
  lsu_req_hold :
  assert property (@(posedge clk) disable iff (checks_off) !(ptw_req_moved || l2_req_moved || snp_rsp_moved))
  else
    $error(
        "lsu_req_hold: a walker, L2 or snoop response request changed or dropped before it was taken"
    );
  lsu_alloc_index :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_alloc_index_bad)
  else
    $error(
        "lsu_alloc_index: an allocated entry is held, repeated or out of range, or a cap is passed"
    );
  lsu_pred :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_pred_bad)
  else
    $error("lsu_pred: a prediction without a load allocated on its lane, or naming no older store");
  lsu_wb_cycle :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_wb_cycle_bad)
  else $error("lsu_wb_cycle: no writeback of an issued load on its pipe in c+3 or c+4 (split)");
  lsu_wb_final :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_wb_final_bad)
  else $error("lsu_wb_final: a writeback after the final one");
  lsu_wb_fields :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_wb_fields_bad)
  else
    $error(
        "lsu_wb_fields: a writeback names no live load, or FWD_SQ names no older store (valid %b thread %b lq %h rob %h outcome %h fwd_sq %h)",
        $sampled(
            wb_valid
        ),
        $sampled(
            wb_thread
        ),
        $sampled(
            wb_lq
        ),
        $sampled(
            wb_rob
        ),
        $sampled(
            wb_outcome
        ),
        $sampled(
            wb_fwd_sq
        )
    );
  lsu_stc_once :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_stc_once_bad)
  else
    $error(
        "lsu_stc_once: store complete thread %0d rob %h without its sta, repeated or early",
        $sampled(
            stc_thread
        ),
        $sampled(
            stc_rob
        )
    );
  lsu_ord_once :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_ord_once_bad)
  else
    $error(
        "lsu_ord_once: ordered completion thread %0d rob %h without a committed ordered op",
        $sampled(
            ord_thread
        ),
        $sampled(
            ord_rob
        )
    );
  lsu_viol_target :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_viol_target_bad)
  else
    $error(
        "lsu_viol_target: violation thread %0d rob %h names no live load or a wrong PC",
        $sampled(
            viol_thread
        ),
        $sampled(
            viol_rob
        )
    );
  lsu_discard_silent :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_discard_silent_bad)
  else $error("lsu_discard_silent: a response for an op discarded in an earlier cycle");
  lsu_ptw_one :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_ptw_one_bad)
  else $error("lsu_ptw_one: a second walk of thread %0d", $sampled(ptw_req_thread));
  lsu_l2_ids :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_l2_ids_bad)
  else
    $error(
        "lsu_l2_ids: request id %0d opcode %0d line %h breaks the id, line or beat rules",
        $sampled(
            l2_req_id
        ),
        $sampled(
            l2_req_opcode
        ),
        $sampled(
            l2_req_line
        )
    );
  lsu_grantack :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_grantack_bad)
  else $error("lsu_grantack: GRANTACK id %0d without a DATA or UPGRADEACK", $sampled(snp_rsp_id));
  lsu_snp_order :
  assert property (@(posedge clk) disable iff (checks_off) !lsu_snp_order_bad)
  else $error("lsu_snp_order: a snoop response without a snoop");
endmodule

bind lk_lsu lk_lsu_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_lsu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_thread(alloc_thread),
    .alloc_kind(alloc_kind),
    .alloc_amo_op(alloc_amo_op),
    .alloc_aq(alloc_aq),
    .alloc_rl(alloc_rl),
    .alloc_rob(alloc_rob),
    .alloc_pc(alloc_pc),
    .alloc_ready(alloc_ready),
    .alloc_lq(alloc_lq),
    .alloc_sq(alloc_sq),
    .pred_valid(pred_valid),
    .pred_sq(pred_sq),
    .ld_valid(ld_valid),
    .ld_thread(ld_thread),
    .ld_lq(ld_lq),
    .ld_base(ld_base),
    .ld_offset(ld_offset),
    .ld_size(ld_size),
    .ld_ready(ld_ready),
    .sta_valid(sta_valid),
    .sta_thread(sta_thread),
    .sta_sq(sta_sq),
    .sta_size(sta_size),
    .sta_ready(sta_ready),
    .std_valid(std_valid),
    .std_thread(std_thread),
    .std_sq(std_sq),
    .std_ready(std_ready),
    .wb_valid(wb_valid),
    .wb_thread(wb_thread),
    .wb_lq(wb_lq),
    .wb_rob(wb_rob),
    .wb_outcome(wb_outcome),
    .wb_fwd_sq(wb_fwd_sq),
    .stc_valid(stc_valid),
    .stc_thread(stc_thread),
    .stc_sq(stc_sq),
    .stc_rob(stc_rob),
    .stc_except(stc_except),
    .ord_valid(ord_valid),
    .ord_thread(ord_thread),
    .ord_rob(ord_rob),
    .cmt_valid(cmt_valid),
    .cmt_thread(cmt_thread),
    .cmt_rob(cmt_rob),
    .cmt_kind(cmt_kind),
    .flush_valid(flush_valid),
    .flush_thread(flush_thread),
    .flush_rob(flush_rob),
    .viol_valid(viol_valid),
    .viol_thread(viol_thread),
    .viol_rob(viol_rob),
    .viol_pc(viol_pc),
    .xlat_priv(xlat_priv),
    .sfence_valid(sfence_valid),
    .ptw_req_valid(ptw_req_valid),
    .ptw_req_ready(ptw_req_ready),
    .ptw_req_thread(ptw_req_thread),
    .ptw_req_vpn(ptw_req_vpn),
    .ptw_req_satp(ptw_req_satp),
    .ptw_rsp_valid(ptw_rsp_valid),
    .ptw_rsp_thread(ptw_rsp_thread),
    .ptw_rsp_fault(ptw_rsp_fault),
    .l2_req_valid(l2_req_valid),
    .l2_req_ready(l2_req_ready),
    .l2_req_opcode(l2_req_opcode),
    .l2_req_id(l2_req_id),
    .l2_req_line(l2_req_line),
    .l2_req_beat(l2_req_beat),
    .l2_req_data(l2_req_data),
    .l2_rsp_valid(l2_rsp_valid),
    .l2_rsp_opcode(l2_rsp_opcode),
    .l2_rsp_id(l2_rsp_id),
    .l2_rsp_grant(l2_rsp_grant),
    .l2_rsp_beat(l2_rsp_beat),
    .snp_valid(snp_valid),
    .snp_ready(snp_ready),
    .snp_opcode(snp_opcode),
    .snp_line(snp_line),
    .snp_rsp_valid(snp_rsp_valid),
    .snp_rsp_ready(snp_rsp_ready),
    .snp_rsp_opcode(snp_rsp_opcode),
    .snp_rsp_id(snp_rsp_id),
    .snp_rsp_beat(snp_rsp_beat),
    .snp_rsp_data(snp_rsp_data)
);

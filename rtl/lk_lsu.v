// Lyskamm-LSQ load-store unit top level.
module lk_lsu #(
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
    ld_signed,
    ld_ready,

    sta_valid,
    sta_thread,
    sta_sq,
    sta_base,
    sta_offset,
    sta_size,
    sta_ready,

    std_valid,
    std_thread,
    std_sq,
    std_data,
    std_ready,

    wb_valid,
    wb_thread,
    wb_lq,
    wb_rob,
    wb_data,
    wb_outcome,
    wb_fwd_sq,
    wb_reason,
    wb_cause,
    wb_tval,

    stc_valid,
    stc_thread,
    stc_sq,
    stc_rob,
    stc_except,
    stc_cause,
    stc_tval,

    ord_valid,
    ord_thread,
    ord_rob,
    ord_data,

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

    xlat_satp,
    xlat_priv,
    xlat_sum,
    xlat_mxr,

    sfence_valid,
    sfence_thread,
    sfence_va_valid,
    sfence_va,
    sfence_asid_valid,
    sfence_asid,

    ptw_req_valid,
    ptw_req_ready,
    ptw_req_thread,
    ptw_req_vpn,
    ptw_req_satp,
    ptw_rsp_valid,
    ptw_rsp_thread,
    ptw_rsp_pte,
    ptw_rsp_level,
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
    l2_rsp_data,
    snp_valid,
    snp_ready,
    snp_opcode,
    snp_line,
    snp_rsp_valid,
    snp_rsp_ready,
    snp_rsp_opcode,
    snp_rsp_id,
    snp_rsp_beat,
    snp_rsp_data,

    reg_valid,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_rdata
);

  // Shared constants, most of which the top does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // ALLOCATION
  input wire [LK_ALLOC_LANES-1:0] alloc_valid;
  input wire [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  input wire [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  input wire [LK_ALLOC_LANES*LK_AMO_OP_W-1:0] alloc_amo_op;
  input wire [LK_ALLOC_LANES-1:0] alloc_aq;
  // An atomic runs only once no older entry of its thread is left in the store buffer, so the
  // release bit has nothing more to order.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_ALLOC_LANES-1:0] alloc_rl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LK_ALLOC_LANES*LK_ROB_W-1:0] alloc_rob;
  input wire [LK_ALLOC_LANES*LK_PC_W-1:0] alloc_pc;
  output wire [LK_THREADS-1:0] alloc_ready;
  output wire [LK_ALLOC_LANES*LK_LQ_IDX_W-1:0] alloc_lq;
  output wire [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] alloc_sq;
  output wire [LK_ALLOC_LANES-1:0] pred_valid;  // one cycle after the alloc
  output wire [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] pred_sq;

  // LOAD ISSUE
  input wire [LK_LD_PIPES-1:0] ld_valid;
  input wire [LK_LD_PIPES*LK_TID_W-1:0] ld_thread;
  input wire [LK_LD_PIPES*LK_LQ_IDX_W-1:0] ld_lq;
  input wire [LK_LD_PIPES*LK_XLEN-1:0] ld_base;
  input wire [LK_LD_PIPES*LK_OFFSET_W-1:0] ld_offset;
  input wire [LK_LD_PIPES*LK_SIZE_W-1:0] ld_size;
  input wire [LK_LD_PIPES-1:0] ld_signed;
  output wire [LK_LD_PIPES*LK_THREADS-1:0] ld_ready;  // pipe-major

  // STORE ADDRESS AND DATA ISSUE
  input wire sta_valid;
  input wire [LK_TID_W-1:0] sta_thread;
  input wire [LK_SQ_IDX_W-1:0] sta_sq;
  input wire [LK_XLEN-1:0] sta_base;
  input wire [LK_OFFSET_W-1:0] sta_offset;
  input wire [LK_SIZE_W-1:0] sta_size;
  output wire [LK_THREADS-1:0] sta_ready;

  input wire std_valid;
  input wire [LK_TID_W-1:0] std_thread;
  input wire [LK_SQ_IDX_W-1:0] std_sq;
  input wire [LK_XLEN-1:0] std_data;
  output wire [LK_THREADS-1:0] std_ready;

  // LOAD WRITEBACK
  output wire [LK_LD_PIPES-1:0] wb_valid;
  output wire [LK_LD_PIPES*LK_TID_W-1:0] wb_thread;
  output wire [LK_LD_PIPES*LK_LQ_IDX_W-1:0] wb_lq;
  output wire [LK_LD_PIPES*LK_ROB_W-1:0] wb_rob;
  output wire [LK_LD_PIPES*LK_XLEN-1:0] wb_data;
  output wire [LK_LD_PIPES*LK_OUTCOME_W-1:0] wb_outcome;
  output wire [LK_LD_PIPES*LK_SQ_IDX_W-1:0] wb_fwd_sq;
  output wire [LK_LD_PIPES*LK_REASON_W-1:0] wb_reason;
  output wire [LK_LD_PIPES*LK_CAUSE_W-1:0] wb_cause;
  output wire [LK_LD_PIPES*LK_XLEN-1:0] wb_tval;

  // STORE COMPLETE
  output wire stc_valid;
  output wire [LK_TID_W-1:0] stc_thread;
  output wire [LK_SQ_IDX_W-1:0] stc_sq;
  output wire [LK_ROB_W-1:0] stc_rob;
  output wire stc_except;
  output wire [LK_CAUSE_W-1:0] stc_cause;
  output wire [LK_XLEN-1:0] stc_tval;

  // ORDERED COMPLETION
  output wire ord_valid;
  output wire [LK_TID_W-1:0] ord_thread;
  output wire [LK_ROB_W-1:0] ord_rob;
  output wire [LK_XLEN-1:0] ord_data;

  // COMMIT
  input wire [LK_CMT_LANES-1:0] cmt_valid;
  input wire [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  input wire [LK_CMT_LANES*LK_ROB_W-1:0] cmt_rob;
  input wire [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;

  // FLUSH AND VIOLATION
  input wire flush_valid;
  input wire [LK_TID_W-1:0] flush_thread;
  input wire [LK_ROB_W-1:0] flush_rob;

  output wire viol_valid;
  output wire [LK_TID_W-1:0] viol_thread;
  output wire [LK_ROB_W-1:0] viol_rob;
  output wire [LK_PC_W-1:0] viol_pc;

  // TRANSLATION CONTROL
  input wire [LK_THREADS*LK_SATP_W-1:0] xlat_satp;
  input wire [LK_THREADS*LK_PRIV_W-1:0] xlat_priv;
  input wire [LK_THREADS-1:0] xlat_sum;
  input wire [LK_THREADS-1:0] xlat_mxr;

  input wire sfence_valid;
  input wire [LK_TID_W-1:0] sfence_thread;
  input wire sfence_va_valid;
  input wire [LK_VA_W-1:0] sfence_va;
  input wire sfence_asid_valid;
  input wire [LK_ASID_W-1:0] sfence_asid;

  // PAGE TABLE WALKER
  output wire ptw_req_valid;
  input wire ptw_req_ready;
  output wire [LK_TID_W-1:0] ptw_req_thread;
  output wire [LK_VPN_W-1:0] ptw_req_vpn;
  output wire [LK_SATP_W-1:0] ptw_req_satp;
  input wire ptw_rsp_valid;
  input wire [LK_TID_W-1:0] ptw_rsp_thread;
  input wire [LK_PTE_W-1:0] ptw_rsp_pte;
  input wire [LK_PTW_LEVEL_W-1:0] ptw_rsp_level;
  input wire [LK_PTW_FAULT_W-1:0] ptw_rsp_fault;

  // L2 CHANNELS
  output wire l2_req_valid;
  input wire l2_req_ready;
  output wire [LK_L2_REQ_W-1:0] l2_req_opcode;
  output wire [LK_L2_ID_W-1:0] l2_req_id;
  output wire [LK_LINE_W-1:0] l2_req_line;
  output wire [LK_BEAT_W-1:0] l2_req_beat;
  output wire [LK_REFILL_W-1:0] l2_req_data;
  input wire l2_rsp_valid;
  input wire [LK_L2_RSP_W-1:0] l2_rsp_opcode;
  input wire [LK_L2_ID_W-1:0] l2_rsp_id;
  input wire [LK_MESI_W-1:0] l2_rsp_grant;
  input wire [LK_BEAT_W-1:0] l2_rsp_beat;
  input wire [LK_REFILL_W-1:0] l2_rsp_data;

  input wire snp_valid;
  output wire snp_ready;
  input wire [LK_SNP_W-1:0] snp_opcode;
  input wire [LK_LINE_W-1:0] snp_line;
  output wire snp_rsp_valid;
  input wire snp_rsp_ready;
  output wire [LK_SNPRSP_W-1:0] snp_rsp_opcode;
  output wire [LK_L2_ID_W-1:0] snp_rsp_id;  // GRANTACK only
  output wire [LK_BEAT_W-1:0] snp_rsp_beat;
  output wire [LK_REFILL_W-1:0] snp_rsp_data;

  // REGISTERS
  input wire reg_valid;
  input wire reg_write;
  input wire [LK_REG_ADDR_W-1:0] reg_addr;
  input wire [LK_REG_DATA_W-1:0] reg_wdata;
  output wire [LK_REG_DATA_W-1:0] reg_rdata;

  // WIDTHS
  localparam L = LK_ALLOC_LANES;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam B = LK_SB_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam JW = LK_SQ_IDX_W;
  localparam WORD_W = LK_PA_W - LK_WORD_OFF_W;
  localparam INDEX_W = LK_PAGE_OFF_W - LK_WORD_OFF_W;
  localparam LINE_BITS = 8 * LK_LINE_BYTES;
  localparam CREDIT_W = LK_RPL_IDX_W + 1;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam HALF_IDX_W = LK_FLT_HASHES * LK_FLT_IDX_W;
  localparam RM_LANES = LK_CMT_LOADS_MAX + 2;
  localparam SNAP_LANES = 2 * P;
  localparam REG_EVENT_W = T * LK_CNT_COUNT * LK_CNT_INC_W;

  // RESET
  wire rst_sync_n;

  lk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ALLOCATION WIRES
  wire [L-1:0] alloc_lq_we;
  wire [LK_ALLOC_LOADS_MAX*LQ_ENTRIES-1:0] alloc_lq_pick;
  wire [LK_ALLOC_LOADS_MAX-1:0] alloc_lq_take;
  wire [L-1:0] alloc_sq_we;
  wire [T*LK_LQ_CNT_W-1:0] alloc_lq_count;
  wire [T*LK_SQ_CNT_W-1:0] alloc_sq_count;
  wire [T-1:0] alloc_thr_active;

  // PIPE CONTROL WIRES
  wire [P-1:0] agu_rei_ready;
  wire [P-1:0] ins_valid_s4;
  wire [P*LK_TID_W-1:0] ins_thread_s4;
  wire [P*LK_ROB_W-1:0] ins_rob_s4;
  wire [P*IW-1:0] ins_lq_s4;
  wire [P-1:0] ins_epoch_s4;
  wire [P*LK_REASON_W-1:0] ins_reason_s4;
  wire [P*LK_ROB_W-1:0] ins_event_s4;
  wire [P*LK_VA_W-1:0] ins_va_s4;
  wire [P*LK_SIZE_W-1:0] ins_size_s4;
  wire [P-1:0] ins_signed_s4;
  wire [P-1:0] ins_split_s4;
  wire agu_lq_rei_ready;
  wire [P-1:0] agu_s2_valid;
  wire [P*IW-1:0] agu_s2_lq;
  wire [P-1:0] agu_s2_epoch;
  wire [P-1:0] agu_s2_half;
  wire [P*WORD_W-1:0] agu_s2_word;
  wire [P*LK_WORD_BYTES-1:0] agu_s2_mask;
  wire [P*LK_VA_W-1:0] agu_s2_va;
  wire [P*LK_SIZE_W-1:0] agu_s2_size;
  wire [P-1:0] agu_s2_signed;
  wire [P-1:0] agu_s2_split;
  wire [P-1:0] agu_s4_valid;
  wire [P*IW-1:0] agu_s4_lq;
  wire [P-1:0] agu_s4_epoch;
  wire [P-1:0] agu_s4_half;
  wire [P-1:0] agu_s4_exec;
  wire [P-1:0] agu_s4_fwd_sq;
  wire [P*LK_ROB_W-1:0] agu_s4_fwd_rob;
  wire [P-1:0] agu_s4_fwd_sb;
  wire [SNAP_LANES-1:0] agu_snap_valid;
  wire [SNAP_LANES*IW-1:0] agu_snap_lq;
  wire [SNAP_LANES-1:0] agu_snap_half;
  wire sta_s1_valid;
  wire [JW-1:0] sta_s1_sq;
  wire [LK_VA_W-1:0] sta_s1_va;
  wire [LK_SIZE_W-1:0] sta_s1_size;
  wire sta_s2_valid;
  wire [JW-1:0] sta_s2_sq;
  wire sta_s2_half;
  wire sta_s2_miss;
  wire sta_s2_fault;
  wire [LK_PPN_W-1:0] sta_s2_frame;
  wire sq_rei_ready;
  wire agu_std_valid;
  wire [LK_TLB_PORTS-1:0] tlb_lookup_valid_s2;
  wire [LK_TLB_PORTS*LK_TID_W-1:0] tlb_lookup_thread_s2;
  wire [LK_TLB_PORTS*LK_XLEN-1:0] tlb_lookup_va_s2;
  wire [LK_TLB_PORTS-1:0] tlb_lookup_read_s2;
  wire [LK_TLB_PORTS-1:0] tlb_lookup_write_s2;
  wire [P-1:0] fwd_ld_valid_s2;
  wire [P*LK_TID_W-1:0] fwd_ld_thread_s2;
  wire [P*LK_ROB_W-1:0] fwd_ld_rob_s2;
  wire [P*INDEX_W-1:0] fwd_ld_word_s2;
  wire [P*LK_WORD_BYTES-1:0] fwd_ld_mask_s2;
  wire [P*LK_PPN_W-1:0] fwd_ld_frame_s3;
  wire [P-1:0] dc_ld_valid_s1;
  wire [P*INDEX_W-1:0] dc_ld_index_s1;
  wire [P-1:0] dc_ld_valid_s2;
  wire [P*LK_TID_W-1:0] dc_ld_thread_s2;
  wire [P*LK_PA_W-1:0] dc_ld_pa_s2;
  wire [P-1:0] dc_ld_xlat_s2;
  wire [P-1:0] agu_flt_valid_s3;
  wire [P*LK_TID_W-1:0] agu_flt_thread_s3;
  wire [P*IW-1:0] agu_flt_lq_s3;
  wire [P-1:0] agu_flt_epoch_s3;
  wire [P-1:0] agu_flt_half_s3;
  wire [P*LK_LINE_W-1:0] agu_flt_line_s3;
  wire agu_sta_valid_s3;
  wire [LK_TID_W-1:0] agu_sta_thread_s3;
  wire [LK_ROB_W-1:0] agu_sta_rob_s3;
  wire [JW-1:0] agu_sta_sq_s3;
  wire agu_sta_half_s3;
  wire [WORD_W-1:0] agu_sta_word_s3;
  wire [LK_WORD_BYTES-1:0] agu_sta_mask_s3;

  // LOAD QUEUE WIRES
  wire lq_rei_valid;
  wire [LK_TID_W-1:0] lq_rei_thread;
  wire [IW-1:0] lq_rei_lq;
  wire lq_rei_epoch;
  wire [LK_ROB_W-1:0] lq_rei_rob;
  wire [LK_VA_W-1:0] lq_rei_va;
  wire [LK_SIZE_W-1:0] lq_rei_size;
  wire lq_rei_signed;
  wire lq_rei_split;
  wire [RM_LANES-1:0] lq_rm_thread;
  wire [RM_LANES*2-1:0] lq_rm_flt_valid;
  wire [RM_LANES*2*HALF_IDX_W-1:0] lq_rm_flt_idx;
  wire [LQ_ENTRIES-1:0] lq_free;
  wire [LQ_ENTRIES-1:0] lq_epoch;
  wire [LQ_ENTRIES*LK_ROB_W-1:0] lq_rob;
  wire [2*LQ_ENTRIES-1:0] lq_flt_ins;
  wire lq_scam_hit;
  wire [LK_ROB_W-1:0] lq_scam_ld_rob;
  wire [LK_PC_W-1:0] lq_scam_ld_pc;
  wire lq_lcam_hit;
  wire [LK_ROB_W-1:0] lq_lcam_ld_rob;
  wire [LK_PC_W-1:0] lq_lcam_ld_pc;
  wire [T-1:0] lq_fence_busy;

  // STORE QUEUE WIRES
  wire sq_rei_valid;
  wire [LK_TID_W-1:0] sq_rei_thread;
  wire [JW-1:0] sq_rei_sq;
  wire [LK_VA_W-1:0] sq_rei_va;
  wire [LK_SIZE_W-1:0] sq_rei_size;
  wire [T-1:0] sq_std_ready;
  wire sq_wake_std_valid;
  wire [LK_TID_W-1:0] sq_wake_std_thread;
  wire [LK_ROB_W-1:0] sq_wake_std_rob;
  wire sq_rel_valid;
  wire [LK_TID_W-1:0] sq_rel_thread;
  wire [LK_KIND_W-1:0] sq_rel_kind;
  wire [LK_AMO_OP_W-1:0] sq_rel_amo_op;
  wire sq_rel_aq;
  wire [LK_ROB_W-1:0] sq_rel_rob;
  wire [LK_SIZE_W-1:0] sq_rel_size;
  wire [WORD_W-1:0] sq_rel_word0;
  wire [LK_WORD_BYTES-1:0] sq_rel_mask0;
  wire [WORD_W-1:0] sq_rel_word1;
  wire [LK_WORD_BYTES-1:0] sq_rel_mask1;
  wire [LK_XLEN-1:0] sq_rel_data;
  wire [SQ_ENTRIES-1:0] sq_free;
  wire sq_wake_drain_valid;
  wire [LK_TID_W-1:0] sq_wake_drain_thread;
  wire [LK_ROB_W-1:0] sq_wake_drain_rob;
  wire [T-1:0] sq_order_busy;
  wire [SQ_ENTRIES-1:0] sq_fwd_valid;
  wire [SQ_ENTRIES*LK_TID_W-1:0] sq_fwd_thread;
  wire [SQ_ENTRIES*LK_KIND_W-1:0] sq_fwd_kind;
  wire [SQ_ENTRIES*LK_ROB_W-1:0] sq_fwd_rob;
  wire [SQ_ENTRIES-1:0] sq_fwd_committed;
  wire [SQ_ENTRIES-1:0] sq_fwd_offv;
  wire [SQ_ENTRIES*INDEX_W-1:0] sq_fwd_word;
  wire [SQ_ENTRIES*LK_WORD_OFF_W-1:0] sq_fwd_lane;
  wire [SQ_ENTRIES*LK_WORD_BYTES-1:0] sq_fwd_mask0;
  wire [SQ_ENTRIES*LK_WORD_BYTES-1:0] sq_fwd_mask1;
  wire [SQ_ENTRIES-1:0] sq_fwd_pav0;
  wire [SQ_ENTRIES-1:0] sq_fwd_pav1;
  wire [SQ_ENTRIES*LK_PPN_W-1:0] sq_fwd_frame0;
  wire [SQ_ENTRIES*LK_PPN_W-1:0] sq_fwd_frame1;
  wire [SQ_ENTRIES-1:0] sq_fwd_datav;
  wire [SQ_ENTRIES*LK_XLEN-1:0] sq_fwd_data;
  wire [SQ_ENTRIES*SQ_ENTRIES-1:0] sq_fwd_younger;

  // FORWARDING WIRES
  wire [P-1:0] fwd_valid_s4;
  wire [P*LK_OUTCOME_W-1:0] fwd_outcome_s4;
  wire [P*LK_REASON_W-1:0] fwd_reason_s4;
  wire [P*JW-1:0] fwd_sq_s4;
  wire [P*LK_ROB_W-1:0] fwd_rob_s4;
  wire [P-1:0] fwd_committed_s4;
  wire [P*LK_XLEN-1:0] fwd_word_s4;

  // REPLAY AND FLUSH WIRES
  wire [P-1:0] rpl_park_valid;
  wire [P*IW-1:0] rpl_park_lq;
  wire [P-1:0] rpl_park_epoch;
  wire [P*LK_REASON_W-1:0] rpl_park_reason;
  wire [P*LK_ROB_W-1:0] rpl_park_event;
  wire [P-1:0] rpl_rei_valid;
  wire [P*LK_TID_W-1:0] rpl_rei_thread;
  wire [P*LK_ROB_W-1:0] rpl_rei_rob;
  wire [P*IW-1:0] rpl_rei_lq;
  wire [P-1:0] rpl_rei_epoch;
  wire [P*LK_VA_W-1:0] rpl_rei_va;
  wire [P*LK_SIZE_W-1:0] rpl_rei_size;
  wire [P-1:0] rpl_rei_signed;
  wire [P-1:0] rpl_rei_split;
  wire [T*CREDIT_W-1:0] rpl_credit;
  wire [T-1:0] rpl_kill_valid;
  wire [T*LK_ROB_W-1:0] rpl_kill_rob;
  wire [T-1:0] core_kill;
  wire [T-1:0] viol_kill;

  // STORE BUFFER WIRES
  wire [T-1:0] sq_rel_ready;  // per thread, room for one entry
  wire [T-1:0] sq_rel_pair_ready;  // per thread, room for two
  wire sb_dc_lock_valid;
  wire [LK_SB_IDX_W-1:0] sb_dc_lock_entry;
  wire [LK_TID_W-1:0] sb_dc_lock_thread;
  wire sb_dc_lock_sc;
  wire [LK_LINE_W-1:0] sb_dc_lock_line;
  wire [LK_BANKS-1:0] sb_dc_lock_rd_banks;
  wire sb_dc_wr_valid;
  wire [LK_SB_IDX_W-1:0] sb_dc_wr_entry;
  wire [LK_TID_W-1:0] sb_dc_wr_thread;
  wire [LK_LINE_W-1:0] sb_dc_wr_line;
  wire [LK_BANKS-1:0] sb_dc_wr_banks;
  wire [LK_LINE_BYTES-1:0] sb_dc_wr_mask;
  wire [LINE_BITS-1:0] sb_dc_wr_data;
  wire sb_own_valid;
  wire [LK_TID_W-1:0] sb_own_thread;
  wire [LK_LINE_W-1:0] sb_own_line;
  wire [T-1:0] sb_dc_hold_valid;
  wire [T*LK_LINE_W-1:0] sb_dc_hold_line;
  wire sb_lev_valid;
  wire [LK_TID_W-1:0] sb_lev_thread;
  wire [LK_LINE_W-1:0] sb_lev_line;
  wire sb_drain_valid;
  wire [LK_TID_W-1:0] sb_drain_thread;
  wire [LK_ROB_W-1:0] sb_drain_rob;
  wire [B-1:0] sb_fwd_valid;
  wire [B*LK_TID_W-1:0] sb_fwd_thread;
  wire [B*LK_LINE_W-1:0] sb_fwd_line;
  wire [B*LK_LINE_BYTES-1:0] sb_fwd_mask;
  wire [B*LINE_BITS-1:0] sb_fwd_data;
  wire [B-1:0] sb_fwd_atomic;
  wire [B*LK_ROB_W-1:0] sb_fwd_rob;
  wire [B*B-1:0] sb_fwd_younger;
  wire [T-1:0] sb_order_busy;
  wire ord_performed_valid;
  wire [LK_TID_W-1:0] ord_performed_thread;
  wire [LK_ROB_W-1:0] ord_performed_rob;

  // DATA TLB WIRES
  wire [LK_TLB_PORTS*LK_PA_W-1:0] tlb_pa_s2;
  wire [LK_TLB_PORTS-1:0] tlb_hit_s2;
  wire [LK_TLB_PORTS-1:0] tlb_miss_s2;
  wire [LK_TLB_PORTS-1:0] tlb_fault_s2;
  wire [LK_TLB_PORTS*LK_CAUSE_W-1:0] tlb_cause_s2;
  wire [T-1:0] tlb_walk_done;

  // L1 DATA CACHE WIRES
  wire [P-1:0] dc_ld_hit_s3;
  wire [P-1:0] dc_ld_replay_s4;
  wire [P*LK_REASON_W-1:0] dc_ld_reason_s4;
  wire [P*LK_MSHR_IDX_W-1:0] dc_ld_mshr_s4;
  wire [P*LK_XLEN-1:0] dc_ld_word_s4;
  wire [P-1:0] dc_ld_miss_s4;
  wire [P*LK_TID_W-1:0] dc_ld_thread_s4;
  wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  wire [T-1:0] dc_mshr_free;
  wire dc_fill_done_valid;
  wire [LK_MSHR_IDX_W-1:0] dc_fill_done_mshr;
  wire dc_sb_lock_ready;
  wire dc_sb_lock_rsp_valid;
  wire [LK_SB_IDX_W-1:0] dc_sb_lock_rsp_entry;
  wire [1:0] dc_sb_lock_rsp_status;
  wire [LINE_BITS-1:0] dc_sb_lock_rsp_data;
  wire dc_sb_wr_ready;
  wire dc_sb_wr_done_valid;
  wire [LK_SB_IDX_W-1:0] dc_sb_wr_done_entry;
  wire [LK_THREADS-1:0] dc_sb_own_ready;
  wire dc_sb_own_done_valid;
  wire [LK_LINE_W-1:0] dc_sb_own_done_line;
  wire [LK_BANKS-1:0] dc_sb_bank_busy;
  wire [T-1:0] dc_sb_hold_snoop;
  wire dc_sb_lev_valid;
  wire [LK_LINE_W-1:0] dc_sb_lev_line;
  wire dc_sb_lev_inv;
  wire dc_sbw_valid;
  wire [LK_TID_W-1:0] dc_sbw_thread;
  wire [LK_LINE_W-1:0] dc_sbw_line;

  // REGISTER BLOCK WIRES
  wire [REG_EVENT_W-1:0] reg_event_inc;
  wire reg_mdp_enable;
  wire [T-1:0] reg_full_search;
  wire [LK_CTRL_SSIT_CLEAR_W-1:0] reg_ssit_clear_log2;

  // DISAMBIGUATION WIRES
  wire [P-1:0] dis_probe_replay_s3;
  wire [P*SLOT_W-1:0] dis_probe_slot_s3;
  wire [P-1:0] s3_flt_valid;
  wire [P*IW-1:0] s3_flt_lq;
  wire [P-1:0] s3_flt_epoch;
  wire [P-1:0] s3_flt_half;
  wire [P*HALF_IDX_W-1:0] s3_flt_idx;
  wire flt_walk_ready;
  wire scam_valid;
  wire [LK_TID_W-1:0] scam_thread;
  wire [LK_ROB_W-1:0] scam_rob;
  wire [2*WORD_W-1:0] scam_word;
  wire [2*LK_WORD_BYTES-1:0] scam_mask;
  wire [LK_PROBE_QUEUE-1:0] lsnap_valid;
  wire [LK_PROBE_QUEUE*LK_TID_W-1:0] lsnap_thread;
  wire lcam_valid;
  wire [LK_PROBE_QUEUE-1:0] lcam_hot;
  wire [LK_LINE_W-1:0] lcam_line;
  wire [LK_PROBE_QUEUE-1:0] dis_probe_done;
  wire [T*LK_PROBE_QUEUE-1:0] dis_probe_busy;
  wire dis_viol_valid;
  wire [LK_TID_W-1:0] dis_viol_thread;
  wire [T-1:0] dis_viol_kill;
  wire [LK_ROB_W-1:0] dis_viol_rob;
  wire [LK_PC_W-1:0] dis_viol_pc;
  wire dis_viol_store;
  wire [JW-1:0] dis_viol_sq;
  wire dis_sb_ready;
  wire dis_lev_ready;
  wire [T-1:0] dis_flt_mode;
  wire [REG_EVENT_W-1:0] dis_event_inc;

  // THREAD ACTIVITY
  genvar thread;

  generate
    for (thread = 0; thread < T; thread = thread + 1) begin : g_active
      assign alloc_thr_active[thread] =
          (alloc_lq_count[thread*LK_LQ_CNT_W+:LK_LQ_CNT_W] != {LK_LQ_CNT_W{1'b0}})
          || (alloc_sq_count[thread*LK_SQ_CNT_W+:LK_SQ_CNT_W] != {LK_SQ_CNT_W{1'b0}});
    end
  endgenerate

  // KILL SOURCES OF THE QUEUES
  // The LQ, the SQ and the predictor take the core flush and the violation apart and compare
  // each op with both, because the merged kill of the flush controller waits on a compare of the
  // two ids and leaves too little of the cycle for the fan-out into the queues.
  generate
    for (thread = 0; thread < T; thread = thread + 1) begin : g_kill
      assign core_kill[thread] = flush_valid && flush_thread == thread;
      assign viol_kill[thread] = dis_viol_kill[thread];
    end
  endgenerate

  // ORDERING HOLD OF THE LOADS
  assign lq_fence_busy = sq_order_busy | sb_order_busy;

  // ALLOCATION
  lk_alloc #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .alloc_valid   (alloc_valid),
      .alloc_thread  (alloc_thread),
      .alloc_kind    (alloc_kind),
      .alloc_ready   (alloc_ready),
      .alloc_lq      (alloc_lq),
      .alloc_sq      (alloc_sq),
      .alloc_lq_pick (alloc_lq_pick),
      .alloc_lq_take (alloc_lq_take),
      .alloc_lq_we   (alloc_lq_we),
      .alloc_sq_we   (alloc_sq_we),
      .dc_mshr_count (dc_mshr_count),
      .lq_free       (lq_free),
      .sq_free       (sq_free),
      .alloc_lq_count(alloc_lq_count),
      .alloc_sq_count(alloc_sq_count)
  );

  // DEPENDENCE PREDICTOR
  lk_mdp #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_mdp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .alloc_valid        (alloc_valid),
      .alloc_thread       (alloc_thread),
      .alloc_kind         (alloc_kind),
      .alloc_rob          (alloc_rob),
      .alloc_pc           (alloc_pc),
      .alloc_ready        (alloc_ready),
      .alloc_sq           (alloc_sq),
      .pred_valid         (pred_valid),
      .pred_sq            (pred_sq),
      .stc_valid          (stc_valid),
      .stc_sq             (stc_sq),
      .kill_valid         (core_kill),
      .kill_rob           ({T{flush_rob}}),
      .viol_kill          (viol_kill),
      .viol_rob           (dis_viol_rob),
      .dis_viol_valid     (dis_viol_valid),
      .dis_viol_thread    (dis_viol_thread),
      .dis_viol_pc        (dis_viol_pc),
      .dis_viol_store     (dis_viol_store),
      .dis_viol_sq        (dis_viol_sq),
      .reg_mdp_enable     (reg_mdp_enable),
      .reg_ssit_clear_log2(reg_ssit_clear_log2)
  );

  // PIPE CONTROL
  lk_agu #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_agu (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ld_valid            (ld_valid),
      .ld_thread           (ld_thread),
      .ld_lq               (ld_lq),
      .ld_base             (ld_base),
      .ld_offset           (ld_offset),
      .ld_size             (ld_size),
      .ld_signed           (ld_signed),
      .ld_ready            (ld_ready),
      .sta_valid           (sta_valid),
      .sta_thread          (sta_thread),
      .sta_sq              (sta_sq),
      .sta_base            (sta_base),
      .sta_offset          (sta_offset),
      .sta_size            (sta_size),
      .sta_ready           (sta_ready),
      .std_valid           (std_valid),
      .std_thread          (std_thread),
      .std_ready           (std_ready),
      .wb_valid            (wb_valid),
      .wb_thread           (wb_thread),
      .wb_lq               (wb_lq),
      .wb_rob              (wb_rob),
      .wb_data             (wb_data),
      .wb_outcome          (wb_outcome),
      .wb_fwd_sq           (wb_fwd_sq),
      .wb_reason           (wb_reason),
      .wb_cause            (wb_cause),
      .wb_tval             (wb_tval),
      .stc_valid           (stc_valid),
      .stc_thread          (stc_thread),
      .stc_sq              (stc_sq),
      .stc_rob             (stc_rob),
      .stc_except          (stc_except),
      .stc_cause           (stc_cause),
      .stc_tval            (stc_tval),
      .kill_valid          (rpl_kill_valid),
      .kill_rob            (rpl_kill_rob),
      .rpl_rei_valid       (rpl_rei_valid),
      .rpl_rei_thread      (rpl_rei_thread),
      .rpl_rei_rob         (rpl_rei_rob),
      .rpl_rei_lq          (rpl_rei_lq),
      .rpl_rei_epoch       (rpl_rei_epoch),
      .rpl_rei_va          (rpl_rei_va),
      .rpl_rei_size        (rpl_rei_size),
      .rpl_rei_signed      (rpl_rei_signed),
      .rpl_rei_split       (rpl_rei_split),
      .agu_rei_ready       (agu_rei_ready),
      .rpl_credit          (rpl_credit),
      .ins_valid_s4        (ins_valid_s4),
      .ins_thread_s4       (ins_thread_s4),
      .ins_rob_s4          (ins_rob_s4),
      .ins_lq_s4           (ins_lq_s4),
      .ins_epoch_s4        (ins_epoch_s4),
      .ins_reason_s4       (ins_reason_s4),
      .ins_event_s4        (ins_event_s4),
      .ins_va_s4           (ins_va_s4),
      .ins_size_s4         (ins_size_s4),
      .ins_signed_s4       (ins_signed_s4),
      .ins_split_s4        (ins_split_s4),
      .thr_active          (alloc_thr_active),
      .dc_mshr_count       (dc_mshr_count),
      .lq_epoch            (lq_epoch),
      .lq_rob              (lq_rob),
      .lq_rei_valid        (lq_rei_valid),
      .lq_rei_thread       (lq_rei_thread),
      .lq_rei_lq           (lq_rei_lq),
      .lq_rei_epoch        (lq_rei_epoch),
      .lq_rei_rob          (lq_rei_rob),
      .lq_rei_va           (lq_rei_va),
      .lq_rei_size         (lq_rei_size),
      .lq_rei_signed       (lq_rei_signed),
      .lq_rei_split        (lq_rei_split),
      .agu_lq_rei_ready    (agu_lq_rei_ready),
      .agu_s2_valid        (agu_s2_valid),
      .agu_s2_lq           (agu_s2_lq),
      .agu_s2_epoch        (agu_s2_epoch),
      .agu_s2_half         (agu_s2_half),
      .agu_s2_word         (agu_s2_word),
      .agu_s2_mask         (agu_s2_mask),
      .agu_s2_va           (agu_s2_va),
      .agu_s2_size         (agu_s2_size),
      .agu_s2_signed       (agu_s2_signed),
      .agu_s2_split        (agu_s2_split),
      .agu_s4_valid        (agu_s4_valid),
      .agu_s4_lq           (agu_s4_lq),
      .agu_s4_epoch        (agu_s4_epoch),
      .agu_s4_half         (agu_s4_half),
      .agu_s4_exec         (agu_s4_exec),
      .agu_s4_fwd_sq       (agu_s4_fwd_sq),
      .agu_s4_fwd_rob      (agu_s4_fwd_rob),
      .agu_s4_fwd_sb       (agu_s4_fwd_sb),
      .agu_snap_valid      (agu_snap_valid),
      .agu_snap_lq         (agu_snap_lq),
      .agu_snap_half       (agu_snap_half),
      .sq_fwd_kind         (sq_fwd_kind),
      .sq_fwd_rob          (sq_fwd_rob),
      .sta_s1_valid        (sta_s1_valid),
      .sta_s1_sq           (sta_s1_sq),
      .sta_s1_va           (sta_s1_va),
      .sta_s1_size         (sta_s1_size),
      .sta_s2_valid        (sta_s2_valid),
      .sta_s2_sq           (sta_s2_sq),
      .sta_s2_half         (sta_s2_half),
      .sta_s2_miss         (sta_s2_miss),
      .sta_s2_fault        (sta_s2_fault),
      .sta_s2_frame        (sta_s2_frame),
      .sq_rei_valid        (sq_rei_valid),
      .sq_rei_thread       (sq_rei_thread),
      .sq_rei_sq           (sq_rei_sq),
      .sq_rei_va           (sq_rei_va),
      .sq_rei_size         (sq_rei_size),
      .sq_rei_ready        (sq_rei_ready),
      .sq_std_ready        (sq_std_ready),
      .agu_std_valid       (agu_std_valid),
      .tlb_lookup_valid_s2 (tlb_lookup_valid_s2),
      .tlb_lookup_thread_s2(tlb_lookup_thread_s2),
      .tlb_lookup_va_s2    (tlb_lookup_va_s2),
      .tlb_lookup_read_s2  (tlb_lookup_read_s2),
      .tlb_lookup_write_s2 (tlb_lookup_write_s2),
      .tlb_pa_s2           (tlb_pa_s2),
      .tlb_hit_s2          (tlb_hit_s2),
      .tlb_miss_s2         (tlb_miss_s2),
      .tlb_fault_s2        (tlb_fault_s2),
      .tlb_cause_s2        (tlb_cause_s2),
      .fwd_ld_valid_s2     (fwd_ld_valid_s2),
      .fwd_ld_thread_s2    (fwd_ld_thread_s2),
      .fwd_ld_rob_s2       (fwd_ld_rob_s2),
      .fwd_ld_word_s2      (fwd_ld_word_s2),
      .fwd_ld_mask_s2      (fwd_ld_mask_s2),
      .fwd_ld_frame_s3     (fwd_ld_frame_s3),
      .fwd_valid_s4        (fwd_valid_s4),
      .fwd_outcome_s4      (fwd_outcome_s4),
      .fwd_reason_s4       (fwd_reason_s4),
      .fwd_sq_s4           (fwd_sq_s4),
      .fwd_rob_s4          (fwd_rob_s4),
      .fwd_committed_s4    (fwd_committed_s4),
      .fwd_word_s4         (fwd_word_s4),
      .dc_ld_valid_s1      (dc_ld_valid_s1),
      .dc_ld_index_s1      (dc_ld_index_s1),
      .dc_ld_valid_s2      (dc_ld_valid_s2),
      .dc_ld_thread_s2     (dc_ld_thread_s2),
      .dc_ld_pa_s2         (dc_ld_pa_s2),
      .dc_ld_xlat_s2       (dc_ld_xlat_s2),
      .dc_ld_hit_s3        (dc_ld_hit_s3),
      .dc_ld_replay_s4     (dc_ld_replay_s4),
      .dc_ld_reason_s4     (dc_ld_reason_s4),
      .dc_ld_mshr_s4       (dc_ld_mshr_s4),
      .dc_ld_word_s4       (dc_ld_word_s4),
      .agu_flt_valid_s3    (agu_flt_valid_s3),
      .agu_flt_thread_s3   (agu_flt_thread_s3),
      .agu_flt_lq_s3       (agu_flt_lq_s3),
      .agu_flt_epoch_s3    (agu_flt_epoch_s3),
      .agu_flt_half_s3     (agu_flt_half_s3),
      .agu_flt_line_s3     (agu_flt_line_s3),
      .dis_probe_replay_s3 (dis_probe_replay_s3),
      .dis_probe_slot_s3   (dis_probe_slot_s3),
      .agu_sta_valid_s3    (agu_sta_valid_s3),
      .agu_sta_thread_s3   (agu_sta_thread_s3),
      .agu_sta_rob_s3      (agu_sta_rob_s3),
      .agu_sta_sq_s3       (agu_sta_sq_s3),
      .agu_sta_half_s3     (agu_sta_half_s3),
      .agu_sta_word_s3     (agu_sta_word_s3),
      .agu_sta_mask_s3     (agu_sta_mask_s3)
  );

  // LOAD QUEUE
  lk_lq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_lq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .alloc_thread     (alloc_thread),
      .alloc_kind       (alloc_kind),
      .alloc_aq         (alloc_aq),
      .alloc_rob        (alloc_rob),
      .alloc_pc         (alloc_pc),
      .alloc_lq_we      (alloc_lq_we),
      .alloc_lq         (alloc_lq),
      .alloc_lq_pick    (alloc_lq_pick),
      .alloc_lq_take    (alloc_lq_take),
      .alloc_sq_we      (alloc_sq_we),
      .fence_busy       (lq_fence_busy),
      .ord_valid        (ord_performed_valid),
      .ord_thread       (ord_performed_thread),
      .ord_rob          (ord_performed_rob),
      .s2_valid         (agu_s2_valid),
      .s2_lq            (agu_s2_lq),
      .s2_epoch         (agu_s2_epoch),
      .s2_half          (agu_s2_half),
      .s2_word          (agu_s2_word),
      .s2_mask          (agu_s2_mask),
      .s2_va            (agu_s2_va),
      .s2_size          (agu_s2_size),
      .s2_signed        (agu_s2_signed),
      .s2_split         (agu_s2_split),
      .s3_flt_valid     (s3_flt_valid),
      .s3_flt_lq        (s3_flt_lq),
      .s3_flt_epoch     (s3_flt_epoch),
      .s3_flt_half      (s3_flt_half),
      .s3_flt_idx       (s3_flt_idx),
      .s4_valid         (agu_s4_valid),
      .s4_lq            (agu_s4_lq),
      .s4_epoch         (agu_s4_epoch),
      .s4_half          (agu_s4_half),
      .s4_exec          (agu_s4_exec),
      .s4_fwd_sq        (agu_s4_fwd_sq),
      .s4_fwd_rob       (agu_s4_fwd_rob),
      .s4_fwd_sb        (agu_s4_fwd_sb),
      .park_valid       (rpl_park_valid),
      .park_lq          (rpl_park_lq),
      .park_epoch       (rpl_park_epoch),
      .park_reason      (rpl_park_reason),
      .park_event       (rpl_park_event),
      .wake_std_valid   (sq_wake_std_valid),
      .wake_std_thread  (sq_wake_std_thread),
      .wake_std_rob     (sq_wake_std_rob),
      .wake_drain_valid (sq_wake_drain_valid),
      .wake_drain_thread(sq_wake_drain_thread),
      .wake_drain_rob   (sq_wake_drain_rob),
      .wake_fill_valid  (dc_fill_done_valid),
      .wake_fill_mshr   (dc_fill_done_mshr),
      .rei_valid        (lq_rei_valid),
      .rei_ready        (agu_lq_rei_ready),
      .rei_thread       (lq_rei_thread),
      .rei_lq           (lq_rei_lq),
      .rei_epoch        (lq_rei_epoch),
      .rei_rob          (lq_rei_rob),
      .rei_va           (lq_rei_va),
      .rei_size         (lq_rei_size),
      .rei_signed       (lq_rei_signed),
      .rei_split        (lq_rei_split),
      .cmt_valid        (cmt_valid),
      .cmt_thread       (cmt_thread),
      .cmt_rob          (cmt_rob),
      .cmt_kind         (cmt_kind),
      .kill_valid       (core_kill),
      .kill_rob         (flush_rob),
      .viol_kill        (viol_kill),
      .viol_rob         (dis_viol_rob),
      .flt_walk_ready   (flt_walk_ready),
      .rm_thread        (lq_rm_thread),
      .rm_flt_valid     (lq_rm_flt_valid),
      .rm_flt_idx       (lq_rm_flt_idx),
      .lq_free          (lq_free),
      .lq_epoch         (lq_epoch),
      .lq_rob           (lq_rob),
      .lq_flt_ins       (lq_flt_ins),
      .scam_valid       (scam_valid),
      .scam_thread      (scam_thread),
      .scam_rob         (scam_rob),
      .scam_word        (scam_word),
      .scam_mask        (scam_mask),
      .scam_hit         (lq_scam_hit),
      .scam_ld_rob      (lq_scam_ld_rob),
      .scam_ld_pc       (lq_scam_ld_pc),
      .lsnap_valid      (lsnap_valid),
      .lsnap_thread     (lsnap_thread),
      .lsnap_pipe_valid (agu_snap_valid),
      .lsnap_pipe_lq    (agu_snap_lq),
      .lsnap_pipe_half  (agu_snap_half),
      .lcam_valid       (lcam_valid),
      .lcam_hot         (lcam_hot),
      .lcam_line        (lcam_line),
      .lcam_hit         (lq_lcam_hit),
      .lcam_ld_rob      (lq_lcam_ld_rob),
      .lcam_ld_pc       (lq_lcam_ld_pc)
  );

  // STORE QUEUE
  lk_sq #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .alloc_valid         (alloc_valid),
      .alloc_thread        (alloc_thread),
      .alloc_kind          (alloc_kind),
      .alloc_amo_op        (alloc_amo_op),
      .alloc_aq            (alloc_aq),
      .alloc_rob           (alloc_rob),
      .alloc_sq_we         (alloc_sq_we),
      .alloc_sq            (alloc_sq),
      .sta_s1_valid        (sta_s1_valid),
      .sta_s1_sq           (sta_s1_sq),
      .sta_s1_va           (sta_s1_va),
      .sta_s1_size         (sta_s1_size),
      .sta_s2_valid        (sta_s2_valid),
      .sta_s2_sq           (sta_s2_sq),
      .sta_s2_half         (sta_s2_half),
      .sta_s2_miss         (sta_s2_miss),
      .sta_s2_fault        (sta_s2_fault),
      .sta_s2_frame        (sta_s2_frame),
      .walk_done           (tlb_walk_done),
      .sq_rei_valid        (sq_rei_valid),
      .sq_rei_ready        (sq_rei_ready),
      .sq_rei_thread       (sq_rei_thread),
      .sq_rei_sq           (sq_rei_sq),
      .sq_rei_va           (sq_rei_va),
      .sq_rei_size         (sq_rei_size),
      .std_valid           (agu_std_valid),
      .std_thread          (std_thread),
      .std_sq              (std_sq),
      .std_data            (std_data),
      .sq_std_ready        (sq_std_ready),
      .sq_wake_std_valid   (sq_wake_std_valid),
      .sq_wake_std_thread  (sq_wake_std_thread),
      .sq_wake_std_rob     (sq_wake_std_rob),
      .cmt_valid           (cmt_valid),
      .cmt_thread          (cmt_thread),
      .cmt_rob             (cmt_rob),
      .cmt_kind            (cmt_kind),
      .sq_rel_valid        (sq_rel_valid),
      .sq_rel_ready        (sq_rel_ready),
      .sq_rel_pair_ready   (sq_rel_pair_ready),
      .sq_rel_thread       (sq_rel_thread),
      .sq_rel_kind         (sq_rel_kind),
      .sq_rel_amo_op       (sq_rel_amo_op),
      .sq_rel_aq           (sq_rel_aq),
      .sq_rel_rob          (sq_rel_rob),
      .sq_rel_size         (sq_rel_size),
      .sq_rel_word0        (sq_rel_word0),
      .sq_rel_mask0        (sq_rel_mask0),
      .sq_rel_word1        (sq_rel_word1),
      .sq_rel_mask1        (sq_rel_mask1),
      .sq_rel_data         (sq_rel_data),
      .kill_valid          (core_kill),
      .kill_rob            (flush_rob),
      .viol_kill           (viol_kill),
      .viol_rob            (dis_viol_rob),
      .sq_free             (sq_free),
      .sb_drain_valid      (sb_drain_valid),
      .sb_drain_thread     (sb_drain_thread),
      .sb_drain_rob        (sb_drain_rob),
      .sq_wake_drain_valid (sq_wake_drain_valid),
      .sq_wake_drain_thread(sq_wake_drain_thread),
      .sq_wake_drain_rob   (sq_wake_drain_rob),
      .sq_order_busy       (sq_order_busy),
      .sq_fwd_valid        (sq_fwd_valid),
      .sq_fwd_thread       (sq_fwd_thread),
      .sq_fwd_kind         (sq_fwd_kind),
      .sq_fwd_rob          (sq_fwd_rob),
      .sq_fwd_committed    (sq_fwd_committed),
      .sq_fwd_offv         (sq_fwd_offv),
      .sq_fwd_word         (sq_fwd_word),
      .sq_fwd_lane         (sq_fwd_lane),
      .sq_fwd_mask0        (sq_fwd_mask0),
      .sq_fwd_mask1        (sq_fwd_mask1),
      .sq_fwd_pav0         (sq_fwd_pav0),
      .sq_fwd_pav1         (sq_fwd_pav1),
      .sq_fwd_frame0       (sq_fwd_frame0),
      .sq_fwd_frame1       (sq_fwd_frame1),
      .sq_fwd_datav        (sq_fwd_datav),
      .sq_fwd_data         (sq_fwd_data),
      .sq_fwd_younger      (sq_fwd_younger)
  );

  // FORWARDING NETWORK
  lk_fwd #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_fwd (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .fwd_ld_valid_s2 (fwd_ld_valid_s2),
      .fwd_ld_thread_s2(fwd_ld_thread_s2),
      .fwd_ld_rob_s2   (fwd_ld_rob_s2),
      .fwd_ld_word_s2  (fwd_ld_word_s2),
      .fwd_ld_mask_s2  (fwd_ld_mask_s2),
      .fwd_ld_frame_s3 (fwd_ld_frame_s3),
      .sq_fwd_valid    (sq_fwd_valid),
      .sq_fwd_thread   (sq_fwd_thread),
      .sq_fwd_kind     (sq_fwd_kind),
      .sq_fwd_rob      (sq_fwd_rob),
      .sq_fwd_committed(sq_fwd_committed),
      .sq_fwd_offv     (sq_fwd_offv),
      .sq_fwd_word     (sq_fwd_word),
      .sq_fwd_lane     (sq_fwd_lane),
      .sq_fwd_mask0    (sq_fwd_mask0),
      .sq_fwd_mask1    (sq_fwd_mask1),
      .sq_fwd_pav0     (sq_fwd_pav0),
      .sq_fwd_pav1     (sq_fwd_pav1),
      .sq_fwd_frame0   (sq_fwd_frame0),
      .sq_fwd_frame1   (sq_fwd_frame1),
      .sq_fwd_datav    (sq_fwd_datav),
      .sq_fwd_data     (sq_fwd_data),
      .sq_fwd_younger  (sq_fwd_younger),
      .sb_fwd_valid    (sb_fwd_valid),
      .sb_fwd_thread   (sb_fwd_thread),
      .sb_fwd_line     (sb_fwd_line),
      .sb_fwd_mask     (sb_fwd_mask),
      .sb_fwd_data     (sb_fwd_data),
      .sb_fwd_atomic   (sb_fwd_atomic),
      .sb_fwd_rob      (sb_fwd_rob),
      .sb_fwd_younger  (sb_fwd_younger),
      .fwd_valid_s4    (fwd_valid_s4),
      .fwd_outcome_s4  (fwd_outcome_s4),
      .fwd_reason_s4   (fwd_reason_s4),
      .fwd_sq_s4       (fwd_sq_s4),
      .fwd_rob_s4      (fwd_rob_s4),
      .fwd_committed_s4(fwd_committed_s4),
      .fwd_word_s4     (fwd_word_s4)
  );

  // DISAMBIGUATION
  lk_dis #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_dis (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .rm_thread          (lq_rm_thread),
      .rm_flt_valid       (lq_rm_flt_valid),
      .rm_flt_idx         (lq_rm_flt_idx),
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
      .scam_hit           (lq_scam_hit),
      .scam_ld_rob        (lq_scam_ld_rob),
      .scam_ld_pc         (lq_scam_ld_pc),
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
      .lcam_hit           (lq_lcam_hit),
      .lcam_ld_rob        (lq_lcam_ld_rob),
      .lcam_ld_pc         (lq_lcam_ld_pc),
      .dis_probe_busy     (dis_probe_busy),
      .dis_probe_done     (dis_probe_done),
      .kill_valid         (rpl_kill_valid),
      .kill_rob           (rpl_kill_rob),
      .dis_viol_valid     (dis_viol_valid),
      .dis_viol_thread    (dis_viol_thread),
      .dis_viol_kill      (dis_viol_kill),
      .dis_viol_rob       (dis_viol_rob),
      .dis_viol_pc        (dis_viol_pc),
      .dis_viol_store     (dis_viol_store),
      .dis_viol_sq        (dis_viol_sq),
      .reg_full_search    (reg_full_search),
      .dis_flt_mode       (dis_flt_mode),
      .dis_event_inc      (dis_event_inc)
  );

  // REPLAY QUEUE AND FLUSH CONTROLLER
  lk_rpl #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_rpl (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .thr_active          (alloc_thr_active),
      .ins_valid_s4        (ins_valid_s4),
      .ins_thread_s4       (ins_thread_s4),
      .ins_rob_s4          (ins_rob_s4),
      .ins_lq_s4           (ins_lq_s4),
      .ins_epoch_s4        (ins_epoch_s4),
      .ins_reason_s4       (ins_reason_s4),
      .ins_event_s4        (ins_event_s4),
      .ins_va_s4           (ins_va_s4),
      .ins_size_s4         (ins_size_s4),
      .ins_signed_s4       (ins_signed_s4),
      .ins_split_s4        (ins_split_s4),
      .rpl_park_valid      (rpl_park_valid),
      .rpl_park_lq         (rpl_park_lq),
      .rpl_park_epoch      (rpl_park_epoch),
      .rpl_park_reason     (rpl_park_reason),
      .rpl_park_event      (rpl_park_event),
      .tlb_walk_done       (tlb_walk_done),
      .dc_mshr_free        (dc_mshr_free),
      .dc_mshr_count       (dc_mshr_count),
      .sq_wake_std_valid   (sq_wake_std_valid),
      .sq_wake_std_thread  (sq_wake_std_thread),
      .sq_wake_std_rob     (sq_wake_std_rob),
      .sq_wake_drain_valid (sq_wake_drain_valid),
      .sq_wake_drain_thread(sq_wake_drain_thread),
      .sq_wake_drain_rob   (sq_wake_drain_rob),
      .dis_probe_done      (dis_probe_done),
      .lq_epoch            (lq_epoch),
      .rpl_rei_valid       (rpl_rei_valid),
      .rpl_rei_thread      (rpl_rei_thread),
      .rpl_rei_rob         (rpl_rei_rob),
      .rpl_rei_lq          (rpl_rei_lq),
      .rpl_rei_epoch       (rpl_rei_epoch),
      .rpl_rei_va          (rpl_rei_va),
      .rpl_rei_size        (rpl_rei_size),
      .rpl_rei_signed      (rpl_rei_signed),
      .rpl_rei_split       (rpl_rei_split),
      .agu_rei_ready       (agu_rei_ready),
      .rpl_credit          (rpl_credit),
      .flush_valid         (flush_valid),
      .flush_thread        (flush_thread),
      .flush_rob           (flush_rob),
      .dis_viol_valid      (dis_viol_valid),
      .dis_viol_thread     (dis_viol_thread),
      .dis_viol_rob        (dis_viol_rob),
      .dis_viol_pc         (dis_viol_pc),
      .kill_valid          (rpl_kill_valid),
      .kill_rob            (rpl_kill_rob),
      .viol_valid          (viol_valid),
      .viol_thread         (viol_thread),
      .viol_rob            (viol_rob),
      .viol_pc             (viol_pc)
  );

  // STORE BUFFER
  lk_sb #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_sb (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sq_rel_valid         (sq_rel_valid),
      .sq_rel_ready         (sq_rel_ready),
      .sq_rel_pair_ready    (sq_rel_pair_ready),
      .sq_rel_thread        (sq_rel_thread),
      .sq_rel_kind          (sq_rel_kind),
      .sq_rel_amo_op        (sq_rel_amo_op),
      .sq_rel_aq            (sq_rel_aq),
      .sq_rel_rob           (sq_rel_rob),
      .sq_rel_size          (sq_rel_size),
      .sq_rel_word0         (sq_rel_word0),
      .sq_rel_mask0         (sq_rel_mask0),
      .sq_rel_word1         (sq_rel_word1),
      .sq_rel_mask1         (sq_rel_mask1),
      .sq_rel_data          (sq_rel_data),
      .sb_dc_lock_valid     (sb_dc_lock_valid),
      .dc_sb_lock_ready     (dc_sb_lock_ready),
      .sb_dc_lock_entry     (sb_dc_lock_entry),
      .sb_dc_lock_thread    (sb_dc_lock_thread),
      .sb_dc_lock_sc        (sb_dc_lock_sc),
      .sb_dc_lock_line      (sb_dc_lock_line),
      .sb_dc_lock_rd_banks  (sb_dc_lock_rd_banks),
      .dc_sb_lock_rsp_valid (dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry (dc_sb_lock_rsp_entry),
      .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data  (dc_sb_lock_rsp_data),
      .sb_dc_wr_valid       (sb_dc_wr_valid),
      .dc_sb_wr_ready       (dc_sb_wr_ready),
      .sb_dc_wr_entry       (sb_dc_wr_entry),
      .sb_dc_wr_thread      (sb_dc_wr_thread),
      .sb_dc_wr_line        (sb_dc_wr_line),
      .sb_dc_wr_banks       (sb_dc_wr_banks),
      .sb_dc_wr_mask        (sb_dc_wr_mask),
      .sb_dc_wr_data        (sb_dc_wr_data),
      .dc_sb_wr_done_valid  (dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry  (dc_sb_wr_done_entry),
      .sb_own_valid         (sb_own_valid),
      .dc_sb_own_ready      (dc_sb_own_ready),
      .sb_own_thread        (sb_own_thread),
      .sb_own_line          (sb_own_line),
      .dc_sb_own_done_valid (dc_sb_own_done_valid),
      .dc_sb_own_done_line  (dc_sb_own_done_line),
      .dc_sb_bank_busy      (dc_sb_bank_busy),
      .sb_dc_hold_valid     (sb_dc_hold_valid),
      .sb_dc_hold_line      (sb_dc_hold_line),
      .dc_sb_hold_snoop     (dc_sb_hold_snoop),
      .dc_sb_lev_valid      (dc_sb_lev_valid),
      .dc_sb_lev_line       (dc_sb_lev_line),
      .dc_sb_lev_inv        (dc_sb_lev_inv),
      .sb_lev_valid         (sb_lev_valid),
      .sb_lev_thread        (sb_lev_thread),
      .sb_lev_line          (sb_lev_line),
      .dis_sb_ready         (dis_sb_ready),
      .dis_probe_busy       (dis_probe_busy),
      .dis_probe_done       (dis_probe_done),
      .sb_drain_valid       (sb_drain_valid),
      .sb_drain_thread      (sb_drain_thread),
      .sb_drain_rob         (sb_drain_rob),
      .sb_fwd_valid         (sb_fwd_valid),
      .sb_fwd_thread        (sb_fwd_thread),
      .sb_fwd_line          (sb_fwd_line),
      .sb_fwd_mask          (sb_fwd_mask),
      .sb_fwd_data          (sb_fwd_data),
      .sb_fwd_atomic        (sb_fwd_atomic),
      .sb_fwd_rob           (sb_fwd_rob),
      .sb_fwd_younger       (sb_fwd_younger),
      .ord_valid            (ord_valid),
      .ord_thread           (ord_thread),
      .ord_rob              (ord_rob),
      .ord_data             (ord_data),
      .ord_performed_valid  (ord_performed_valid),
      .ord_performed_thread (ord_performed_thread),
      .ord_performed_rob    (ord_performed_rob),
      .sb_order_busy        (sb_order_busy)
  );

  // DATA TLB
  lk_tlb u_tlb (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .xlat_satp           (xlat_satp),
      .xlat_priv           (xlat_priv),
      .xlat_sum            (xlat_sum),
      .xlat_mxr            (xlat_mxr),
      .sfence_valid        (sfence_valid),
      .sfence_thread       (sfence_thread),
      .sfence_va_valid     (sfence_va_valid),
      .sfence_va           (sfence_va),
      .sfence_asid_valid   (sfence_asid_valid),
      .sfence_asid         (sfence_asid),
      .ptw_req_valid       (ptw_req_valid),
      .ptw_req_ready       (ptw_req_ready),
      .ptw_req_thread      (ptw_req_thread),
      .ptw_req_vpn         (ptw_req_vpn),
      .ptw_req_satp        (ptw_req_satp),
      .ptw_rsp_valid       (ptw_rsp_valid),
      .ptw_rsp_thread      (ptw_rsp_thread),
      .ptw_rsp_pte         (ptw_rsp_pte),
      .ptw_rsp_level       (ptw_rsp_level),
      .ptw_rsp_fault       (ptw_rsp_fault),
      .tlb_lookup_valid_s2 (tlb_lookup_valid_s2),
      .tlb_lookup_thread_s2(tlb_lookup_thread_s2),
      .tlb_lookup_va_s2    (tlb_lookup_va_s2),
      .tlb_lookup_read_s2  (tlb_lookup_read_s2),
      .tlb_lookup_write_s2 (tlb_lookup_write_s2),
      .tlb_pa_s2           (tlb_pa_s2),
      .tlb_hit_s2          (tlb_hit_s2),
      .tlb_miss_s2         (tlb_miss_s2),
      .tlb_fault_s2        (tlb_fault_s2),
      .tlb_cause_s2        (tlb_cause_s2),
      .tlb_walk_done       (tlb_walk_done)
  );

  // L1 DATA CACHE
  lk_dc #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_dc (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dc_ld_valid_s1       (dc_ld_valid_s1),
      .dc_ld_index_s1       (dc_ld_index_s1),
      .dc_ld_valid_s2       (dc_ld_valid_s2),
      .dc_ld_thread_s2      (dc_ld_thread_s2),
      .dc_ld_pa_s2          (dc_ld_pa_s2),
      .dc_ld_xlat_s2        (dc_ld_xlat_s2),
      .dc_ld_hit_s3         (dc_ld_hit_s3),
      .dc_ld_replay_s4      (dc_ld_replay_s4),
      .dc_ld_reason_s4      (dc_ld_reason_s4),
      .dc_ld_mshr_s4        (dc_ld_mshr_s4),
      .dc_ld_word_s4        (dc_ld_word_s4),
      .dc_ld_miss_s4        (dc_ld_miss_s4),
      .dc_ld_thread_s4      (dc_ld_thread_s4),
      .thread_active        (alloc_thr_active),
      .dc_mshr_count        (dc_mshr_count),
      .dc_mshr_free         (dc_mshr_free),
      .dc_fill_done_valid   (dc_fill_done_valid),
      .dc_fill_done_mshr    (dc_fill_done_mshr),
      .sb_dc_lock_valid     (sb_dc_lock_valid),
      .dc_sb_lock_ready     (dc_sb_lock_ready),
      .sb_dc_lock_entry     (sb_dc_lock_entry),
      .sb_dc_lock_thread    (sb_dc_lock_thread),
      .sb_dc_lock_sc        (sb_dc_lock_sc),
      .sb_dc_lock_line      (sb_dc_lock_line),
      .sb_dc_lock_rd_banks  (sb_dc_lock_rd_banks),
      .dc_sb_lock_rsp_valid (dc_sb_lock_rsp_valid),
      .dc_sb_lock_rsp_entry (dc_sb_lock_rsp_entry),
      .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
      .dc_sb_lock_rsp_data  (dc_sb_lock_rsp_data),
      .sb_dc_wr_valid       (sb_dc_wr_valid),
      .dc_sb_wr_ready       (dc_sb_wr_ready),
      .sb_dc_wr_entry       (sb_dc_wr_entry),
      .sb_dc_wr_thread      (sb_dc_wr_thread),
      .sb_dc_wr_line        (sb_dc_wr_line),
      .sb_dc_wr_banks       (sb_dc_wr_banks),
      .sb_dc_wr_mask        (sb_dc_wr_mask),
      .sb_dc_wr_data        (sb_dc_wr_data),
      .dc_sb_wr_done_valid  (dc_sb_wr_done_valid),
      .dc_sb_wr_done_entry  (dc_sb_wr_done_entry),
      .sb_own_valid         (sb_own_valid),
      .dc_sb_own_ready      (dc_sb_own_ready),
      .sb_own_thread        (sb_own_thread),
      .sb_own_line          (sb_own_line),
      .dc_sb_own_done_valid (dc_sb_own_done_valid),
      .dc_sb_own_done_line  (dc_sb_own_done_line),
      .dc_sb_bank_busy      (dc_sb_bank_busy),
      .sb_dc_hold_valid     (sb_dc_hold_valid),
      .sb_dc_hold_line      (sb_dc_hold_line),
      .dc_sb_hold_snoop     (dc_sb_hold_snoop),
      .dis_lev_ready        (dis_lev_ready),
      .dc_sb_lev_valid      (dc_sb_lev_valid),
      .dc_sb_lev_line       (dc_sb_lev_line),
      .dc_sb_lev_inv        (dc_sb_lev_inv),
      .dc_sbw_valid         (dc_sbw_valid),
      .dc_sbw_thread        (dc_sbw_thread),
      .dc_sbw_line          (dc_sbw_line),
      .l2_req_valid         (l2_req_valid),
      .l2_req_ready         (l2_req_ready),
      .l2_req_opcode        (l2_req_opcode),
      .l2_req_id            (l2_req_id),
      .l2_req_line          (l2_req_line),
      .l2_req_beat          (l2_req_beat),
      .l2_req_data          (l2_req_data),
      .l2_rsp_valid         (l2_rsp_valid),
      .l2_rsp_opcode        (l2_rsp_opcode),
      .l2_rsp_id            (l2_rsp_id),
      .l2_rsp_grant         (l2_rsp_grant),
      .l2_rsp_beat          (l2_rsp_beat),
      .l2_rsp_data          (l2_rsp_data),
      .snp_valid            (snp_valid),
      .snp_ready            (snp_ready),
      .snp_opcode           (snp_opcode),
      .snp_line             (snp_line),
      .snp_rsp_valid        (snp_rsp_valid),
      .snp_rsp_ready        (snp_rsp_ready),
      .snp_rsp_opcode       (snp_rsp_opcode),
      .snp_rsp_id           (snp_rsp_id),
      .snp_rsp_beat         (snp_rsp_beat),
      .snp_rsp_data         (snp_rsp_data)
  );

  // EVENT COUNTS
  reg [REG_EVENT_W-1:0] event_inc;
  integer event_thread;
  integer event_pipe;
  integer event_counter;
  reg [LK_TID_W-1:0] event_tid;
  reg [LK_OUTCOME_W-1:0] event_outcome;
  reg [LK_REASON_W-1:0] event_reason;
  reg event_wb;
  reg event_miss;

  always @(*) begin
    event_inc = {REG_EVENT_W{1'b0}};
    for (event_thread = 0; event_thread < T; event_thread = event_thread + 1) begin
      event_tid = event_thread[LK_TID_W-1:0];

      for (event_pipe = 0; event_pipe < P; event_pipe = event_pipe + 1) begin
        event_wb = wb_valid[event_pipe] && wb_thread[event_pipe*LK_TID_W+:LK_TID_W] == event_tid;
        event_outcome = wb_outcome[event_pipe*LK_OUTCOME_W+:LK_OUTCOME_W];
        event_reason = wb_reason[event_pipe*LK_REASON_W+:LK_REASON_W];
        event_miss = dc_ld_miss_s4[event_pipe]
            && dc_ld_thread_s4[event_pipe*LK_TID_W+:LK_TID_W] == event_tid;

        if (event_wb && (event_outcome == LK_OUT_HIT || event_outcome == LK_OUT_FWD_SQ
                         || event_outcome == LK_OUT_FWD_SB)) begin
          event_counter = event_thread * LK_CNT_COUNT + LK_CNT_LOADS;
          event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] =
              event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] + 1'b1;
        end

        if (event_wb && event_outcome == LK_OUT_REPLAY) begin
          event_counter = event_thread * LK_CNT_COUNT + LK_CNT_REPLAY_BANK
              + {{(32 - LK_REASON_W) {1'b0}}, event_reason};
          event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] =
              event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] + 1'b1;
        end

        if (event_miss) begin
          event_counter = event_thread * LK_CNT_COUNT + LK_CNT_MISSES;
          event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] =
              event_inc[event_counter*LK_CNT_INC_W+:LK_CNT_INC_W] + 1'b1;
        end
      end

      event_counter = event_thread * LK_CNT_COUNT + LK_CNT_STORES;
      event_inc[event_counter*LK_CNT_INC_W] = sq_rel_valid && sq_rel_ready[sq_rel_thread]
          && sq_rel_thread == event_tid && sq_rel_kind == LK_KIND_STORE;

      event_counter = event_thread * LK_CNT_COUNT + LK_CNT_FLUSHES;
      event_inc[event_counter*LK_CNT_INC_W] = rpl_kill_valid[event_thread];
    end
  end

  // The disambiguation unit fills only the filter, search and violation fields, which the glue
  // above leaves at zero.
  assign reg_event_inc = event_inc | dis_event_inc;

  // REGISTER BLOCK
  lk_regs #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .reg_valid          (reg_valid),
      .reg_write          (reg_write),
      .reg_addr           (reg_addr),
      .reg_wdata          (reg_wdata),
      .reg_rdata          (reg_rdata),
      .reg_event_inc      (reg_event_inc),
      .reg_mdp_enable     (reg_mdp_enable),
      .reg_full_search    (reg_full_search),
      .reg_ssit_clear_log2(reg_ssit_clear_log2),
      .dis_flt_mode       (dis_flt_mode)
  );

endmodule

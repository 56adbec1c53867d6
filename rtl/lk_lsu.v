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
  input wire [LK_ALLOC_LANES-1:0] alloc_rl;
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

  // RESET
  wire rst_sync_n;

  lk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // REGISTERS
  localparam REG_EVENT_W = LK_THREADS * LK_CNT_COUNT * LK_CNT_INC_W;

  wire [REG_EVENT_W-1:0] reg_event_inc;
  wire reg_mdp_enable;
  wire [LK_THREADS-1:0] reg_full_search;
  wire [LK_CTRL_SSIT_CLEAR_W-1:0] reg_ssit_clear_log2;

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
      .reg_ssit_clear_log2(reg_ssit_clear_log2)
  );

  // UNITS NOT YET WIRED
  // Until the pipes and queues are instantiated here, every ready is low so the
  // core and the L2 see a unit that accepts nothing and reports nothing.
  assign reg_event_inc = {REG_EVENT_W{1'b0}};

  // Inputs that no wired unit consumes yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    alloc_valid, alloc_thread, alloc_kind, alloc_amo_op, alloc_aq, alloc_rl, alloc_rob, alloc_pc,
    ld_valid, ld_thread, ld_lq, ld_base, ld_offset, ld_size, ld_signed,
    sta_valid, sta_thread, sta_sq, sta_base, sta_offset, sta_size,
    std_valid, std_thread, std_sq, std_data,
    cmt_valid, cmt_thread, cmt_rob, cmt_kind,
    flush_valid, flush_thread, flush_rob,
    xlat_satp, xlat_priv, xlat_sum, xlat_mxr,
    sfence_valid, sfence_thread, sfence_va_valid, sfence_va, sfence_asid_valid, sfence_asid,
    ptw_req_ready, ptw_rsp_valid, ptw_rsp_thread, ptw_rsp_pte, ptw_rsp_level, ptw_rsp_fault,
    l2_req_ready, l2_rsp_valid, l2_rsp_opcode, l2_rsp_id, l2_rsp_grant, l2_rsp_beat, l2_rsp_data,
    snp_valid, snp_opcode, snp_line, snp_rsp_ready,
    reg_mdp_enable, reg_full_search, reg_ssit_clear_log2
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_ready = {LK_THREADS{1'b0}};
  assign alloc_lq = {LK_ALLOC_LANES * LK_LQ_IDX_W{1'b0}};
  assign alloc_sq = {LK_ALLOC_LANES * LK_SQ_IDX_W{1'b0}};
  assign pred_valid = {LK_ALLOC_LANES{1'b0}};
  assign pred_sq = {LK_ALLOC_LANES * LK_SQ_IDX_W{1'b0}};
  assign ld_ready = {LK_LD_PIPES * LK_THREADS{1'b0}};
  assign sta_ready = {LK_THREADS{1'b0}};
  assign std_ready = {LK_THREADS{1'b0}};

  assign wb_valid = {LK_LD_PIPES{1'b0}};
  assign wb_thread = {LK_LD_PIPES * LK_TID_W{1'b0}};
  assign wb_lq = {LK_LD_PIPES * LK_LQ_IDX_W{1'b0}};
  assign wb_rob = {LK_LD_PIPES * LK_ROB_W{1'b0}};
  assign wb_data = {LK_LD_PIPES * LK_XLEN{1'b0}};
  assign wb_outcome = {LK_LD_PIPES * LK_OUTCOME_W{1'b0}};
  assign wb_fwd_sq = {LK_LD_PIPES * LK_SQ_IDX_W{1'b0}};
  assign wb_reason = {LK_LD_PIPES * LK_REASON_W{1'b0}};
  assign wb_cause = {LK_LD_PIPES * LK_CAUSE_W{1'b0}};
  assign wb_tval = {LK_LD_PIPES * LK_XLEN{1'b0}};

  assign stc_valid = 1'b0;
  assign stc_thread = {LK_TID_W{1'b0}};
  assign stc_sq = {LK_SQ_IDX_W{1'b0}};
  assign stc_rob = {LK_ROB_W{1'b0}};
  assign stc_except = 1'b0;
  assign stc_cause = {LK_CAUSE_W{1'b0}};
  assign stc_tval = {LK_XLEN{1'b0}};

  assign ord_valid = 1'b0;
  assign ord_thread = {LK_TID_W{1'b0}};
  assign ord_rob = {LK_ROB_W{1'b0}};
  assign ord_data = {LK_XLEN{1'b0}};

  assign viol_valid = 1'b0;
  assign viol_thread = {LK_TID_W{1'b0}};
  assign viol_rob = {LK_ROB_W{1'b0}};
  assign viol_pc = {LK_PC_W{1'b0}};

  assign ptw_req_valid = 1'b0;
  assign ptw_req_thread = {LK_TID_W{1'b0}};
  assign ptw_req_vpn = {LK_VPN_W{1'b0}};
  assign ptw_req_satp = {LK_SATP_W{1'b0}};

  assign l2_req_valid = 1'b0;
  assign l2_req_opcode = {LK_L2_REQ_W{1'b0}};
  assign l2_req_id = {LK_L2_ID_W{1'b0}};
  assign l2_req_line = {LK_LINE_W{1'b0}};
  assign l2_req_beat = {LK_BEAT_W{1'b0}};
  assign l2_req_data = {LK_REFILL_W{1'b0}};
  assign snp_ready = 1'b0;
  assign snp_rsp_valid = 1'b0;
  assign snp_rsp_opcode = {LK_SNPRSP_W{1'b0}};
  assign snp_rsp_id = {LK_L2_ID_W{1'b0}};
  assign snp_rsp_beat = {LK_BEAT_W{1'b0}};
  assign snp_rsp_data = {LK_REFILL_W{1'b0}};

endmodule

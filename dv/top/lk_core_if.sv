interface lk_core_if (
    input logic clk,
    input logic rst_n
);
  `include "lk_defs.vh"
  `include "lk_regmap.vh"

  // The testbench repacks the LQ and SQ index fields to this width, so that one
  // virtual interface type serves every LQ_ENTRIES and SQ_ENTRIES build.
  localparam int IDX_W = 8;

  // ALLOCATION
  logic [LK_ALLOC_LANES-1:0] alloc_valid;
  logic [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  logic [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  logic [LK_ALLOC_LANES*LK_AMO_OP_W-1:0] alloc_amo_op;
  logic [LK_ALLOC_LANES-1:0] alloc_aq;
  logic [LK_ALLOC_LANES-1:0] alloc_rl;
  logic [LK_ALLOC_LANES*LK_ROB_W-1:0] alloc_rob;
  logic [LK_ALLOC_LANES*LK_PC_W-1:0] alloc_pc;
  logic [LK_THREADS-1:0] alloc_ready;
  logic [LK_ALLOC_LANES*IDX_W-1:0] alloc_lq;
  logic [LK_ALLOC_LANES*IDX_W-1:0] alloc_sq;
  logic [LK_ALLOC_LANES-1:0] pred_valid;
  logic [LK_ALLOC_LANES*IDX_W-1:0] pred_sq;

  // LOAD ISSUE
  logic [LK_LD_PIPES-1:0] ld_valid;
  logic [LK_LD_PIPES*LK_TID_W-1:0] ld_thread;
  logic [LK_LD_PIPES*IDX_W-1:0] ld_lq;
  logic [LK_LD_PIPES*LK_XLEN-1:0] ld_base;
  logic [LK_LD_PIPES*LK_OFFSET_W-1:0] ld_offset;
  logic [LK_LD_PIPES*LK_SIZE_W-1:0] ld_size;
  logic [LK_LD_PIPES-1:0] ld_signed;
  logic [LK_LD_PIPES*LK_THREADS-1:0] ld_ready;

  // STORE ADDRESS AND DATA ISSUE
  logic sta_valid;
  logic [LK_TID_W-1:0] sta_thread;
  logic [IDX_W-1:0] sta_sq;
  logic [LK_XLEN-1:0] sta_base;
  logic [LK_OFFSET_W-1:0] sta_offset;
  logic [LK_SIZE_W-1:0] sta_size;
  logic [LK_THREADS-1:0] sta_ready;
  logic std_valid;
  logic [LK_TID_W-1:0] std_thread;
  logic [IDX_W-1:0] std_sq;
  logic [LK_XLEN-1:0] std_data;
  logic [LK_THREADS-1:0] std_ready;

  // LOAD WRITEBACK
  logic [LK_LD_PIPES-1:0] wb_valid;
  logic [LK_LD_PIPES*LK_TID_W-1:0] wb_thread;
  logic [LK_LD_PIPES*IDX_W-1:0] wb_lq;
  logic [LK_LD_PIPES*LK_ROB_W-1:0] wb_rob;
  logic [LK_LD_PIPES*LK_XLEN-1:0] wb_data;
  logic [LK_LD_PIPES*LK_OUTCOME_W-1:0] wb_outcome;
  logic [LK_LD_PIPES*IDX_W-1:0] wb_fwd_sq;
  logic [LK_LD_PIPES*LK_REASON_W-1:0] wb_reason;
  logic [LK_LD_PIPES*LK_CAUSE_W-1:0] wb_cause;
  logic [LK_LD_PIPES*LK_XLEN-1:0] wb_tval;

  // STORE COMPLETE AND ORDERED COMPLETION
  logic stc_valid;
  logic [LK_TID_W-1:0] stc_thread;
  logic [IDX_W-1:0] stc_sq;
  logic [LK_ROB_W-1:0] stc_rob;
  logic stc_except;
  logic [LK_CAUSE_W-1:0] stc_cause;
  logic [LK_XLEN-1:0] stc_tval;
  logic ord_valid;
  logic [LK_TID_W-1:0] ord_thread;
  logic [LK_ROB_W-1:0] ord_rob;
  logic [LK_XLEN-1:0] ord_data;

  // COMMIT, FLUSH AND VIOLATION
  logic [LK_CMT_LANES-1:0] cmt_valid;
  logic [LK_CMT_LANES*LK_TID_W-1:0] cmt_thread;
  logic [LK_CMT_LANES*LK_ROB_W-1:0] cmt_rob;
  logic [LK_CMT_LANES*LK_KIND_W-1:0] cmt_kind;
  logic flush_valid;
  logic [LK_TID_W-1:0] flush_thread;
  logic [LK_ROB_W-1:0] flush_rob;
  logic viol_valid;
  logic [LK_TID_W-1:0] viol_thread;
  logic [LK_ROB_W-1:0] viol_rob;
  logic [LK_PC_W-1:0] viol_pc;

  // TRANSLATION CONTROL
  logic [LK_THREADS*LK_SATP_W-1:0] xlat_satp;
  logic [LK_THREADS*LK_PRIV_W-1:0] xlat_priv;
  logic [LK_THREADS-1:0] xlat_sum;
  logic [LK_THREADS-1:0] xlat_mxr;
  logic sfence_valid;
  logic [LK_TID_W-1:0] sfence_thread;
  logic sfence_va_valid;
  logic [LK_VA_W-1:0] sfence_va;
  logic sfence_asid_valid;
  logic [LK_ASID_W-1:0] sfence_asid;

  // REGISTERS
  logic reg_valid;
  logic reg_write;
  logic [LK_REG_ADDR_W-1:0] reg_addr;
  logic [LK_REG_DATA_W-1:0] reg_wdata;
  logic [LK_REG_DATA_W-1:0] reg_rdata;
endinterface

`timescale 1ns / 1ps
module tb;
  parameter int LQ_ENTRIES = 72;
  parameter int SQ_ENTRIES = 56;
  parameter int FLT_COUNTERS = 512;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam int IDX_W = 8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) lk_tb_pkg::lk_cycle <= lk_tb_pkg::lk_cycle + 1;

  // INTERFACES
  lk_core_if core (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lk_l2_if l2 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lk_ptw_if ptw (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // QUEUE INDEX REPACKING
  wire [LK_ALLOC_LANES*LK_LQ_IDX_W-1:0] alloc_lq_dut;
  wire [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] alloc_sq_dut;
  wire [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] pred_sq_dut;
  wire [LK_LD_PIPES*LK_LQ_IDX_W-1:0] ld_lq_dut;
  wire [LK_SQ_IDX_W-1:0] sta_sq_dut;
  wire [LK_SQ_IDX_W-1:0] std_sq_dut;
  wire [LK_LD_PIPES*LK_LQ_IDX_W-1:0] wb_lq_dut;
  wire [LK_LD_PIPES*LK_SQ_IDX_W-1:0] wb_fwd_sq_dut;
  wire [LK_SQ_IDX_W-1:0] stc_sq_dut;

  genvar lane;
  generate
    for (lane = 0; lane < LK_ALLOC_LANES; lane = lane + 1) begin : g_alloc_lane
      assign core.alloc_lq[lane*IDX_W+:IDX_W] = IDX_W'(alloc_lq_dut[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]);
      assign core.alloc_sq[lane*IDX_W+:IDX_W] = IDX_W'(alloc_sq_dut[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]);
      assign core.pred_sq[lane*IDX_W+:IDX_W] = IDX_W'(pred_sq_dut[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]);
    end
    for (lane = 0; lane < LK_LD_PIPES; lane = lane + 1) begin : g_pipe
      assign ld_lq_dut[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W] = core.ld_lq[lane*IDX_W+:LK_LQ_IDX_W];
      assign core.wb_lq[lane*IDX_W+:IDX_W] = IDX_W'(wb_lq_dut[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]);
      assign core.wb_fwd_sq[lane*IDX_W+:IDX_W] = IDX_W'(wb_fwd_sq_dut[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]);
    end
  endgenerate
  assign sta_sq_dut  = core.sta_sq[LK_SQ_IDX_W-1:0];
  assign std_sq_dut  = core.std_sq[LK_SQ_IDX_W-1:0];
  assign core.stc_sq = IDX_W'(stc_sq_dut);

  // DESIGN
  lk_lsu #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(core.alloc_valid),
      .alloc_thread(core.alloc_thread),
      .alloc_kind(core.alloc_kind),
      .alloc_amo_op(core.alloc_amo_op),
      .alloc_aq(core.alloc_aq),
      .alloc_rl(core.alloc_rl),
      .alloc_rob(core.alloc_rob),
      .alloc_pc(core.alloc_pc),
      .alloc_ready(core.alloc_ready),
      .alloc_lq(alloc_lq_dut),
      .alloc_sq(alloc_sq_dut),
      .pred_valid(core.pred_valid),
      .pred_sq(pred_sq_dut),
      .ld_valid(core.ld_valid),
      .ld_thread(core.ld_thread),
      .ld_lq(ld_lq_dut),
      .ld_base(core.ld_base),
      .ld_offset(core.ld_offset),
      .ld_size(core.ld_size),
      .ld_signed(core.ld_signed),
      .ld_ready(core.ld_ready),
      .sta_valid(core.sta_valid),
      .sta_thread(core.sta_thread),
      .sta_sq(sta_sq_dut),
      .sta_base(core.sta_base),
      .sta_offset(core.sta_offset),
      .sta_size(core.sta_size),
      .sta_ready(core.sta_ready),
      .std_valid(core.std_valid),
      .std_thread(core.std_thread),
      .std_sq(std_sq_dut),
      .std_data(core.std_data),
      .std_ready(core.std_ready),
      .wb_valid(core.wb_valid),
      .wb_thread(core.wb_thread),
      .wb_lq(wb_lq_dut),
      .wb_rob(core.wb_rob),
      .wb_data(core.wb_data),
      .wb_outcome(core.wb_outcome),
      .wb_fwd_sq(wb_fwd_sq_dut),
      .wb_reason(core.wb_reason),
      .wb_cause(core.wb_cause),
      .wb_tval(core.wb_tval),
      .stc_valid(core.stc_valid),
      .stc_thread(core.stc_thread),
      .stc_sq(stc_sq_dut),
      .stc_rob(core.stc_rob),
      .stc_except(core.stc_except),
      .stc_cause(core.stc_cause),
      .stc_tval(core.stc_tval),
      .ord_valid(core.ord_valid),
      .ord_thread(core.ord_thread),
      .ord_rob(core.ord_rob),
      .ord_data(core.ord_data),
      .cmt_valid(core.cmt_valid),
      .cmt_thread(core.cmt_thread),
      .cmt_rob(core.cmt_rob),
      .cmt_kind(core.cmt_kind),
      .flush_valid(core.flush_valid),
      .flush_thread(core.flush_thread),
      .flush_rob(core.flush_rob),
      .viol_valid(core.viol_valid),
      .viol_thread(core.viol_thread),
      .viol_rob(core.viol_rob),
      .viol_pc(core.viol_pc),
      .xlat_satp(core.xlat_satp),
      .xlat_priv(core.xlat_priv),
      .xlat_sum(core.xlat_sum),
      .xlat_mxr(core.xlat_mxr),
      .sfence_valid(core.sfence_valid),
      .sfence_thread(core.sfence_thread),
      .sfence_va_valid(core.sfence_va_valid),
      .sfence_va(core.sfence_va),
      .sfence_asid_valid(core.sfence_asid_valid),
      .sfence_asid(core.sfence_asid),
      .ptw_req_valid(ptw.ptw_req_valid),
      .ptw_req_ready(ptw.ptw_req_ready),
      .ptw_req_thread(ptw.ptw_req_thread),
      .ptw_req_vpn(ptw.ptw_req_vpn),
      .ptw_req_satp(ptw.ptw_req_satp),
      .ptw_rsp_valid(ptw.ptw_rsp_valid),
      .ptw_rsp_thread(ptw.ptw_rsp_thread),
      .ptw_rsp_pte(ptw.ptw_rsp_pte),
      .ptw_rsp_level(ptw.ptw_rsp_level),
      .ptw_rsp_fault(ptw.ptw_rsp_fault),
      .l2_req_valid(l2.l2_req_valid),
      .l2_req_ready(l2.l2_req_ready),
      .l2_req_opcode(l2.l2_req_opcode),
      .l2_req_id(l2.l2_req_id),
      .l2_req_line(l2.l2_req_line),
      .l2_req_beat(l2.l2_req_beat),
      .l2_req_data(l2.l2_req_data),
      .l2_rsp_valid(l2.l2_rsp_valid),
      .l2_rsp_opcode(l2.l2_rsp_opcode),
      .l2_rsp_id(l2.l2_rsp_id),
      .l2_rsp_grant(l2.l2_rsp_grant),
      .l2_rsp_beat(l2.l2_rsp_beat),
      .l2_rsp_data(l2.l2_rsp_data),
      .snp_valid(l2.snp_valid),
      .snp_ready(l2.snp_ready),
      .snp_opcode(l2.snp_opcode),
      .snp_line(l2.snp_line),
      .snp_rsp_valid(l2.snp_rsp_valid),
      .snp_rsp_ready(l2.snp_rsp_ready),
      .snp_rsp_opcode(l2.snp_rsp_opcode),
      .snp_rsp_id(l2.snp_rsp_id),
      .snp_rsp_beat(l2.snp_rsp_beat),
      .snp_rsp_data(l2.snp_rsp_data),
      .reg_valid(core.reg_valid),
      .reg_write(core.reg_write),
      .reg_addr(core.reg_addr),
      .reg_wdata(core.reg_wdata),
      .reg_rdata(core.reg_rdata)
  );

  // ENVIRONMENT
  lk_tb_pkg::lk_env env;

  initial begin
    env = new(core, l2, ptw);
    env.lq_entries = LQ_ENTRIES;
    env.sq_entries = SQ_ENTRIES;
    env.flt_counters = FLT_COUNTERS;
    env.configure();
    fork
      env.run();
    join_none
  end

  // Reset starts low and is released after a few cycles. Later resets are asserted
  // and released 3 ns after a rising edge, away from the edges that sample the ports.
  initial begin
    repeat (6) @(posedge clk);
    #3 rst_n = 1'b1;
    forever begin
      @(posedge clk);
      if (env != null && env.reset_due()) begin
        #3 rst_n = 1'b0;
        repeat (env.reset_cycles()) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (env != null && env.finished) begin
      env.finish();
      $finish;
    end
  end
endmodule

// Unknown control outputs of the gate-level top after each release of reset.
module lk_reset_x_chk (
    clk,
    rst_n,
    alloc_ready,
    pred_valid,
    ld_ready,
    sta_ready,
    std_ready,
    wb_valid,
    stc_valid,
    ord_valid,
    viol_valid,
    ptw_req_valid,
    l2_req_valid,
    snp_ready,
    snp_rsp_valid
);
  `include "lk_defs.vh"

  localparam WINDOW = 64;  // cycles checked after each release
  localparam CONTROL_W = 3 * LK_THREADS + LK_ALLOC_LANES + LK_LD_PIPES * LK_THREADS + LK_LD_PIPES + 7;

  input wire clk;
  input wire rst_n;
  input wire [LK_THREADS-1:0] alloc_ready;
  input wire [LK_ALLOC_LANES-1:0] pred_valid;
  input wire [LK_LD_PIPES*LK_THREADS-1:0] ld_ready;
  input wire [LK_THREADS-1:0] sta_ready;
  input wire [LK_THREADS-1:0] std_ready;
  input wire [LK_LD_PIPES-1:0] wb_valid;
  input wire stc_valid;
  input wire ord_valid;
  input wire viol_valid;
  input wire ptw_req_valid;
  input wire l2_req_valid;
  input wire snp_ready;
  input wire snp_rsp_valid;

  int unsigned since_release = 0;
  int unsigned cycles_checked = 0;
  int unsigned unknown_cycles = 0;

  wire [CONTROL_W-1:0] controls = {
    alloc_ready,
    pred_valid,
    ld_ready,
    sta_ready,
    std_ready,
    wb_valid,
    stc_valid,
    ord_valid,
    viol_valid,
    ptw_req_valid,
    l2_req_valid,
    snp_ready,
    snp_rsp_valid
  };

  // The window opens at the first edge that samples reset released, and each reset opens it again.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      since_release <= 0;
    end else if (since_release < WINDOW) begin
      since_release <= since_release + 1;
      cycles_checked <= cycles_checked + 1;
      if ($isunknown(controls)) begin
        unknown_cycles <= unknown_cycles + 1;
        $error("RESET-X cycle %0d after reset: a control output is unknown (alloc_ready %b pred_valid %b ld_ready %b sta_ready %b std_ready %b wb_valid %b stc %b ord %b viol %b ptw_req %b l2_req %b snp_ready %b snp_rsp %b)",
               since_release, alloc_ready, pred_valid, ld_ready, sta_ready, std_ready, wb_valid,
               stc_valid, ord_valid, viol_valid, ptw_req_valid, l2_req_valid, snp_ready,
               snp_rsp_valid);
      end
    end
  end

  final begin
    $display("RESET-X %0d cycles checked after reset, %0d with an unknown control output",
             cycles_checked, unknown_cycles);
    if (cycles_checked == 0) $error("RESET-X no cycle after reset was checked");
  end
endmodule

bind lk_lsu lk_reset_x_chk u_reset_x_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_ready  (alloc_ready),
    .pred_valid   (pred_valid),
    .ld_ready     (ld_ready),
    .sta_ready    (sta_ready),
    .std_ready    (std_ready),
    .wb_valid     (wb_valid),
    .stc_valid    (stc_valid),
    .ord_valid    (ord_valid),
    .viol_valid   (viol_valid),
    .ptw_req_valid(ptw_req_valid),
    .l2_req_valid (l2_req_valid),
    .snp_ready    (snp_ready),
    .snp_rsp_valid(snp_rsp_valid)
);

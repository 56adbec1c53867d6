interface lk_ptw_if (
    input logic clk,
    input logic rst_n
);
  `include "lk_defs.vh"

  logic ptw_req_valid;
  logic ptw_req_ready;
  logic [LK_TID_W-1:0] ptw_req_thread;
  logic [LK_VPN_W-1:0] ptw_req_vpn;
  logic [LK_SATP_W-1:0] ptw_req_satp;

  logic ptw_rsp_valid;
  logic [LK_TID_W-1:0] ptw_rsp_thread;
  logic [LK_PTE_W-1:0] ptw_rsp_pte;
  logic [LK_PTW_LEVEL_W-1:0] ptw_rsp_level;
  logic [LK_PTW_FAULT_W-1:0] ptw_rsp_fault;
endinterface

interface lk_l2_if (
    input logic clk,
    input logic rst_n
);
  `include "lk_defs.vh"

  // REQUEST
  logic l2_req_valid;
  logic l2_req_ready;
  logic [LK_L2_REQ_W-1:0] l2_req_opcode;
  logic [LK_L2_ID_W-1:0] l2_req_id;
  logic [LK_LINE_W-1:0] l2_req_line;
  logic [LK_BEAT_W-1:0] l2_req_beat;
  logic [LK_REFILL_W-1:0] l2_req_data;

  // RESPONSE
  logic l2_rsp_valid;
  logic [LK_L2_RSP_W-1:0] l2_rsp_opcode;
  logic [LK_L2_ID_W-1:0] l2_rsp_id;
  logic [LK_MESI_W-1:0] l2_rsp_grant;
  logic [LK_BEAT_W-1:0] l2_rsp_beat;
  logic [LK_REFILL_W-1:0] l2_rsp_data;

  // SNOOP
  logic snp_valid;
  logic snp_ready;
  logic [LK_SNP_W-1:0] snp_opcode;
  logic [LK_LINE_W-1:0] snp_line;

  // SNOOP RESPONSE AND GRANTACK
  logic snp_rsp_valid;
  logic snp_rsp_ready;
  logic [LK_SNPRSP_W-1:0] snp_rsp_opcode;
  logic [LK_L2_ID_W-1:0] snp_rsp_id;
  logic [LK_BEAT_W-1:0] snp_rsp_beat;
  logic [LK_REFILL_W-1:0] snp_rsp_data;
endinterface

// L2 request register of the L1.
module lk_dc_l2 (
    clk,
    rst_n,
    putm_valid,
    putm_index,
    putm_line,
    putm_data,
    putm_load,
    req_valid,
    req_id,
    req_opcode,
    req_line,
    req_load,
    l2_req_valid,
    l2_req_ready,
    l2_req_opcode,
    l2_req_id,
    l2_req_line,
    l2_req_beat,
    l2_req_data
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = LK_MSHR_IDX_W;
  localparam LW = LK_LINE_W;
  localparam LINE_DATA_W = LK_LINE_BYTES * 8;

  input wire clk;
  input wire rst_n;
  input wire putm_valid;
  input wire [LK_L2_ID_W-1:0] putm_index;
  input wire [LW-1:0] putm_line;
  input wire [LINE_DATA_W-1:0] putm_data;
  output reg putm_load;
  input wire req_valid;
  input wire [IW-1:0] req_id;
  input wire [LK_L2_REQ_W-1:0] req_opcode;
  input wire [LW-1:0] req_line;
  output reg req_load;
  output reg l2_req_valid;
  input wire l2_req_ready;
  output reg [LK_L2_REQ_W-1:0] l2_req_opcode;
  output reg [LK_L2_ID_W-1:0] l2_req_id;
  output reg [LW-1:0] l2_req_line;
  output reg [LK_BEAT_W-1:0] l2_req_beat;
  output reg [LK_REFILL_W-1:0] l2_req_data;

  reg beat1_q;  // second PUTM beat owed next
  reg [LK_L2_ID_W-1:0] beat1_id_q;
  reg [LW-1:0] beat1_line_q;
  reg [LK_REFILL_W-1:0] beat1_data_q;

  wire taken = l2_req_valid && l2_req_ready;
  wire can_load = !l2_req_valid || taken;

  // SOURCE SELECT
  always @(*) begin
    putm_load = 1'b0;
    req_load  = 1'b0;
    if (can_load && !beat1_q) begin
      if (putm_valid) putm_load = 1'b1;
      else if (req_valid) req_load = 1'b1;
    end
  end

  // REQUEST REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_req_valid <= 1'b0;
      l2_req_opcode <= LK_L2_GETS;
      l2_req_id <= {LK_L2_ID_W{1'b0}};
      l2_req_line <= {LW{1'b0}};
      l2_req_beat <= {LK_BEAT_W{1'b0}};
      l2_req_data <= {LK_REFILL_W{1'b0}};
      beat1_q <= 1'b0;
    end else if (can_load) begin
      l2_req_valid <= beat1_q || putm_valid || req_valid;
      l2_req_beat  <= {LK_BEAT_W{1'b0}};
      if (beat1_q) begin
        l2_req_opcode <= LK_L2_PUTM;
        l2_req_id <= beat1_id_q;
        l2_req_line <= beat1_line_q;
        l2_req_beat <= 1'b1;
        l2_req_data <= beat1_data_q;
        beat1_q <= 1'b0;
      end else if (putm_valid) begin
        l2_req_opcode <= LK_L2_PUTM;
        l2_req_id <= putm_index;
        l2_req_line <= putm_line;
        l2_req_data <= putm_data[0+:LK_REFILL_W];
        beat1_q <= 1'b1;
      end else if (req_valid) begin
        l2_req_opcode <= req_opcode;
        l2_req_id <= req_id;
        l2_req_line <= req_line;
      end
    end
  end

  // SECOND PUTM BEAT
  always @(posedge clk) begin
    if (putm_load) begin
      beat1_id_q   <= putm_index;
      beat1_line_q <= putm_line;
      beat1_data_q <= putm_data[LK_REFILL_W+:LK_REFILL_W];
    end
  end

endmodule

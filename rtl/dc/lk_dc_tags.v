// Three tag copies of the L1, one read port each and one shared write.
module lk_dc_tags (
    clk,
    rd_en,
    rd_row,
    rd_data,
    wr_en,
    wr_row,
    wr_data
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COPIES = LK_LD_PIPES + 1;
  localparam ROW_W = LK_DC_SET_W - 2;
  localparam ROWS = LK_DC_SETS / 4;
  localparam TAG_FIELD_W = LK_PA_W - LK_PAGE_OFF_W;
  localparam TAG_ROW_W = 4 * LK_DC_WAYS * TAG_FIELD_W;

  input wire clk;
  input wire [COPIES-1:0] rd_en;
  input wire [COPIES*ROW_W-1:0] rd_row;
  output wire [COPIES*TAG_ROW_W-1:0] rd_data;
  input wire wr_en;
  input wire [ROW_W-1:0] wr_row;
  input wire [TAG_ROW_W-1:0] wr_data;

  genvar copy;

  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      lk_ram_1r1w #(
          .WIDTH(TAG_ROW_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk(clk),
          .rd_en(rd_en[copy]),
          .rd_addr(rd_row[copy*ROW_W+:ROW_W]),
          .rd_data(rd_data[copy*TAG_ROW_W+:TAG_ROW_W]),
          .wr_en(wr_en),
          .wr_addr(wr_row),
          .wr_data(wr_data)
      );
    end
  endgenerate

endmodule

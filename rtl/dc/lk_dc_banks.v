// Eight data banks of the L1, four single-port way macros each.
module lk_dc_banks (
    clk,
    bank_en,
    bank_write,
    bank_addr,
    bank_wdata,
    bank_rdata
);
  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAY_BANKS = LK_BANKS * LK_DC_WAYS;

  input wire clk;
  input wire [WAY_BANKS-1:0] bank_en;  // bank-major, way in the low bits
  input wire [LK_BANKS-1:0] bank_write;
  input wire [LK_BANKS*LK_DC_SET_W-1:0] bank_addr;
  input wire [LK_BANKS*LK_XLEN-1:0] bank_wdata;
  output wire [WAY_BANKS*LK_XLEN-1:0] bank_rdata;

  genvar bank;
  genvar way;

  generate
    for (bank = 0; bank < LK_BANKS; bank = bank + 1) begin : g_bank
      for (way = 0; way < LK_DC_WAYS; way = way + 1) begin : g_way
        lk_ram_sp #(
            .WIDTH(LK_XLEN),
            .DEPTH(LK_DC_SETS)
        ) u_ram (
            .clk(clk),
            .en(bank_en[bank*LK_DC_WAYS+way]),
            .write(bank_write[bank]),
            .addr(bank_addr[bank*LK_DC_SET_W+:LK_DC_SET_W]),
            .wdata(bank_wdata[bank*LK_XLEN+:LK_XLEN]),
            .rdata(bank_rdata[(bank*LK_DC_WAYS+way)*LK_XLEN+:LK_XLEN])
        );
      end
    end
  endgenerate

endmodule

// Single-port RAM wrapper, flops up to 4,096 bits and ASAP7 macros above.
module lk_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    clk,
    en,
    write,
    addr,
    wdata,
    rdata
);
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS_MAX = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH <= FLOP_BITS_MAX);

  // fakeram_256x64
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam MAPPED = (WIDTH % MACRO_WIDTH == 0) && (DEPTH % MACRO_DEPTH == 0);
  localparam COLUMNS = WIDTH / MACRO_WIDTH;
  localparam ROWS = DEPTH / MACRO_DEPTH;

  input wire clk;
  input wire en;
  input wire write;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  generate
    if (USE_FLOPS) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && write) mem[addr] <= wdata;
        if (en && !write) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;

    end else if (MAPPED) begin : g_macro

      // MACRO TILES
      wire [ROWS*WIDTH-1:0] row_rdata;
      wire [ROWS-1:0] row_en;
      genvar row;
      genvar column;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram_256x64 u_macro (
              .clk(clk),
              .ce_in(row_en[row]),
              .we_in(write),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in(wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // ROW SELECT
      if (ROWS == 1) begin : g_one_row
        assign row_en = en;
        assign rdata  = row_rdata;
      end else begin : g_rows
        localparam ROW_W = ADDR_W - MACRO_ADDR_W;
        wire [ROW_W-1:0] row_addr = addr[ADDR_W-1:MACRO_ADDR_W];
        reg  [ROW_W-1:0] read_row_q;

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
          assign row_en[row] = en && (row_addr == row);
        end

        // The select follows reads only, so that rdata holds over idle and write cycles as the
        // macro output does.
        always @(posedge clk) if (en && !write) read_row_q <= row_addr;

        assign rdata = row_rdata[read_row_q*WIDTH+:WIDTH];
      end

    end else begin : g_unmapped
      // unmapped size stops elaboration
      lk_ram_sp_size_has_no_macro u_unmapped ();
    end
  endgenerate

endmodule

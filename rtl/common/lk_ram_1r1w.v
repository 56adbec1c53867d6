// One-read one-write RAM wrapper, flops up to 4,096 bits and ASAP7 register files above.
module lk_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS_MAX = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH <= FLOP_BITS_MAX);

  // fakeregfile_128x64 where the depth allows, else fakeregfile_64x64
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : 64;
  localparam MACRO_ADDR_W = (MACRO_DEPTH == 128) ? 7 : 6;
  localparam MAPPED = (WIDTH % MACRO_WIDTH == 0) && (DEPTH % MACRO_DEPTH == 0);
  localparam COLUMNS = WIDTH / MACRO_WIDTH;
  localparam ROWS = DEPTH / MACRO_DEPTH;

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  generate
    if (USE_FLOPS) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // A read of the address being written returns the old word, as the macro model does.
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;

    end else if (MAPPED) begin : g_macro

      // MACRO TILES
      wire [ROWS*WIDTH-1:0] row_rd_data;
      wire [ROWS-1:0] row_rd_en;
      wire [ROWS-1:0] row_wr_en;
      genvar row;
      genvar column;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 128) begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en[row]),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(row_rd_data[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_wr_en[row]),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en[row]),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(row_rd_data[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_wr_en[row]),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // ROW SELECT
      if (ROWS == 1) begin : g_one_row
        assign row_rd_en = rd_en;
        assign row_wr_en = wr_en;
        assign rd_data   = row_rd_data;
      end else begin : g_rows
        localparam ROW_W = ADDR_W - MACRO_ADDR_W;
        wire [ROW_W-1:0] rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        wire [ROW_W-1:0] wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        reg  [ROW_W-1:0] read_row_q;

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
          assign row_rd_en[row] = rd_en && (rd_row == row);
          assign row_wr_en[row] = wr_en && (wr_row == row);
        end

        always @(posedge clk) if (rd_en) read_row_q <= rd_row;

        assign rd_data = row_rd_data[read_row_q*WIDTH+:WIDTH];
      end

    end else begin : g_unmapped
      // unmapped size stops elaboration
      lk_ram_1r1w_size_has_no_macro u_unmapped ();
    end
  endgenerate

endmodule

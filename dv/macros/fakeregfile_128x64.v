// Simulation model of the ASAP7 fakeregfile_128x64 one-read one-write register file.
module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  localparam WIDTH = 64;
  localparam DEPTH = 128;
  localparam ADDR_W = 7;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // The array updates by nonblocking assignment, so a read of the address written at the same
  // edge returns the old word. The output holds while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in === 1'bx) rdata_out <= {WIDTH{1'bx}};
    else if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

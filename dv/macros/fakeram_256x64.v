// Simulation model of the ASAP7 fakeram_256x64 single-port macro.
module fakeram_256x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  localparam WIDTH = 64;
  localparam DEPTH = 256;
  localparam ADDR_W = 8;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // The output register holds its value through idle and write cycles.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && we_in === 1'bx)) begin
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in && we_in) begin
      if (^addr_in === 1'bx) begin
        for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
      end else begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

// Allocation-order age matrix over the store queue entries.
module lk_sq_age #(
    parameter ENTRIES = 56
) (
    clk,
    rst_n,

    alloc_we,
    alloc_onehot,
    present,

    younger
);

  input wire clk;
  input wire rst_n;

  input wire alloc_we;
  input wire [ENTRIES-1:0] alloc_onehot;
  input wire [ENTRIES-1:0] present;  // valid or lingering this cycle

  output wire [ENTRIES*ENTRIES-1:0] younger;  // bit i*ENTRIES+j: i younger than j

  reg [ENTRIES-1:0] row_q[0:ENTRIES-1];

  genvar row;

  // A new entry is younger than every entry present in its allocation cycle, and
  // no older entry may stay marked younger than it, so its column is cleared.
  generate
    for (row = 0; row < ENTRIES; row = row + 1) begin : g_row
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q[row] <= {ENTRIES{1'b0}};
        end else if (alloc_we) begin
          if (alloc_onehot[row]) row_q[row] <= present & ~alloc_onehot;
          else row_q[row] <= row_q[row] & ~alloc_onehot;
        end
      end

      assign younger[row*ENTRIES+:ENTRIES] = row_q[row];
    end
  endgenerate

endmodule

// Oldest member of a set of load queue entries by the age matrix.
module lk_lq_oldest #(
    parameter ENTRIES = 72,
    parameter INDEX_W = 7
) (
    candidates,
    older,
    oldest_hot,
    oldest_index,
    any
);

  input wire [ENTRIES-1:0] candidates;
  input wire [ENTRIES*ENTRIES-1:0] older;
  output reg [ENTRIES-1:0] oldest_hot;
  output reg [INDEX_W-1:0] oldest_index;
  output wire any;

  integer entry;

  always @(*) begin
    oldest_index = {INDEX_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      oldest_hot[entry] = candidates[entry] && !(|(candidates & older[entry*ENTRIES+:ENTRIES]));
      if (oldest_hot[entry]) oldest_index = oldest_index | entry[INDEX_W-1:0];
    end
  end

  assign any = |candidates;

endmodule

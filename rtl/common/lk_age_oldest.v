// Oldest member of a set of queue entries by an age matrix.
module lk_age_oldest #(
    parameter ENTRIES = 72,
    parameter INDEX_W = 7,
    parameter ENCODE  = 1    // 0 ties oldest_index to zero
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

  // Row e of the matrix marks the entries older than e. A matrix that relates
  // only entries of one thread gives one oldest per thread with candidates.
  integer entry;

  always @(*) begin
    oldest_index = {INDEX_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      oldest_hot[entry] = candidates[entry] && !(|(candidates & older[entry*ENTRIES+:ENTRIES]));
      if (ENCODE != 0 && oldest_hot[entry]) oldest_index = oldest_index | entry[INDEX_W-1:0];
    end
  end

  assign any = |candidates;

endmodule

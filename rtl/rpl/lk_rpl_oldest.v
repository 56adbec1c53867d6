// Oldest member of each thread within a set of replay entries.
module lk_rpl_oldest #(
    parameter ENTRIES = 16
) (
    candidates,
    older,
    oldest_hot
);

  input wire [ENTRIES-1:0] candidates;
  input wire [ENTRIES*ENTRIES-1:0] older;
  output reg [ENTRIES-1:0] oldest_hot;

  // The age matrix relates only entries of one thread, so every thread
  // with a candidate gets exactly one bit.
  integer entry;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      oldest_hot[entry] = candidates[entry] && !(|(candidates & older[entry*ENTRIES+:ENTRIES]));
    end
  end

endmodule

// Age matrix of the load queue in allocation order.
module lk_lq_age #(
    parameter ENTRIES = 72,
    parameter INDEX_W = 7,
    parameter LANES   = 4
) (
    clk,
    rst_n,
    alloc_we,
    alloc_index,
    older
);

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] alloc_we;
  input wire [LANES*INDEX_W-1:0] alloc_index;
  output wire [ENTRIES*ENTRIES-1:0] older;  // bit i*ENTRIES+j: entry j is older than entry i

  reg [ENTRIES-1:0] row_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] row_d[0:ENTRIES-1];

  // LANE DECODE
  reg [ENTRIES-1:0] new_hot;
  reg [ENTRIES-1:0] lane_hot[0:LANES-1];
  reg [ENTRIES-1:0] earlier_hot[0:LANES-1];
  integer lane;
  integer entry;

  always @(*) begin
    new_hot = {ENTRIES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_hot[lane] = {ENTRIES{1'b0}};
      earlier_hot[lane] = new_hot;
      for (entry = 0; entry < ENTRIES; entry = entry + 1)
      lane_hot[lane][entry] = alloc_we[lane] && alloc_index[lane*INDEX_W+:INDEX_W] == entry[INDEX_W-1:0];
      new_hot = new_hot | lane_hot[lane];
    end
  end

  // ROW UPDATE
  // A new entry is younger than everything held and than earlier lanes of its cycle. Rows of
  // free entries keep stale bits, which every select masks with its own candidate set.
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      row_d[entry] = row_q[entry] & ~new_hot;
      for (lane = 0; lane < LANES; lane = lane + 1)
      if (lane_hot[lane][entry]) row_d[entry] = ~new_hot | earlier_hot[lane];
      row_d[entry][entry] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) row_q[entry] <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) row_q[entry] <= row_d[entry];
    end
  end

  genvar row;
  generate
    for (row = 0; row < ENTRIES; row = row + 1) begin : g_row
      assign older[row*ENTRIES+:ENTRIES] = row_q[row];
    end
  endgenerate

endmodule

// Age matrix of the load queue in allocation order.
module lk_lq_age #(
    parameter ENTRIES = 72,
    parameter PICKS   = 3
) (
    clk,
    rst_n,
    alloc_pick,
    alloc_take,
    older
);

  input wire clk;
  input wire rst_n;
  input wire [PICKS*ENTRIES-1:0] alloc_pick;  // one-hot entries offered to the alloc lanes
  input wire [PICKS-1:0] alloc_take;  // pick written this cycle, in lane order
  output wire [ENTRIES*ENTRIES-1:0] older;  // bit i*ENTRIES+j: entry j is older than entry i

  reg [ENTRIES-1:0] row_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] row_d[0:ENTRIES-1];

  // NEW ENTRIES
  // Picks are taken in lane order, so the entries of earlier picks are the earlier lanes. Only
  // the take bits arrive late, and the picks themselves are registers.
  reg [ENTRIES-1:0] pick_hot[0:PICKS-1];
  reg [ENTRIES-1:0] earlier_hot[0:PICKS-1];  // entries of earlier picks, taken or not
  reg [ENTRIES-1:0] offered;
  reg [ENTRIES-1:0] new_hot;
  integer pick;
  integer entry;

  always @(*) begin
    offered = {ENTRIES{1'b0}};
    new_hot = {ENTRIES{1'b0}};
    for (pick = 0; pick < PICKS; pick = pick + 1) begin
      pick_hot[pick] = alloc_pick[pick*ENTRIES+:ENTRIES];
      earlier_hot[pick] = offered;
      offered = offered | pick_hot[pick];
      new_hot = new_hot | ({ENTRIES{alloc_take[pick]}} & pick_hot[pick]);
    end
  end

  // ROW UPDATE
  // Rows of free entries keep stale bits, which every select masks with its own candidates. An
  // earlier pick that is not taken is not new and already counts as older, so its bit in a new
  // row comes from the picks alone and each take bit drives one row select and one column clear.
  reg [ENTRIES-1:0] before_entry;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      before_entry = {ENTRIES{1'b0}};
      for (pick = 0; pick < PICKS; pick = pick + 1)
      before_entry = before_entry | ({ENTRIES{pick_hot[pick][entry]}} & earlier_hot[pick]);
      row_d[entry] = new_hot[entry] ? (~new_hot | before_entry) : (row_q[entry] & ~new_hot);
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

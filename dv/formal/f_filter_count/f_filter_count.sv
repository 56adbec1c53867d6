module f_filter_count #(
    parameter FLT_COUNTERS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [9:0] rm_valid,
    input wire [10*2*$clog2(FLT_COUNTERS)-1:0] rm_idx
);

  localparam C = FLT_COUNTERS;
  localparam FIW = $clog2(FLT_COUNTERS);
  localparam LANES = 10;
  localparam SLOTS = 2 * LANES;
  localparam DEC_W = 5;

  // PLAIN SLOT COUNTS
  // Slot s carries hash s % 2 of lane s / 2. A valid slot counts the valid slots with its
  // index, itself included, and an invalid slot counts zero.
  reg [SLOTS*DEC_W-1:0] slot_count;
  integer slot;
  integer other;

  always @(*) begin
    slot_count = {SLOTS * DEC_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1)
    for (other = 0; other < SLOTS; other = other + 1)
    if (rm_valid[slot/2] && rm_valid[other/2] && rm_idx[other*FIW+:FIW] == rm_idx[slot*FIW+:FIW])
      slot_count[slot*DEC_W+:DEC_W] = slot_count[slot*DEC_W+:DEC_W] + 1'b1;
  end

  wire [1:0] probe_any;
  wire flt_mode;

  lk_dis_filter #(
      .LQ_ENTRIES  (8),
      .SQ_ENTRIES  (6),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .ins_valid    (2'b00),
      .ins_idx      ({4 * FIW{1'b0}}),
      .rm_valid     (rm_valid),
      .rm_idx       (rm_idx),
      .rm_slot_count(slot_count),
      .probe_idx    ({4 * FIW{1'b0}}),
      .probe_any    (probe_any),
      .flt_mode     (flt_mode)
  );

  // The started flop gives the model a state bit, without which the PDR engine leaves a
  // property of inputs alone undecided.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // COUNTER COUNTS
  genvar i;
  generate
    for (i = 0; i < C; i = i + 1) begin : g_counter
      reg [DEC_W-1:0] plain;
      reg [DEC_W-1:0] dec;
      integer lane_slot;
      integer plane;

      always @(*) begin
        plain = {DEC_W{1'b0}};
        for (lane_slot = 0; lane_slot < SLOTS; lane_slot = lane_slot + 1)
        if (rm_valid[lane_slot/2] && rm_idx[lane_slot*FIW+:FIW] == i) plain = plain + 1'b1;
        for (plane = 0; plane < DEC_W; plane = plane + 1) dec[plane] = u_filter.dec_sum[plane][i];
      end

      always @(*) if (started) assert (dec == plain);
    end
  endgenerate

endmodule

module f_filter_count #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512,
    parameter SLOTS_ONLY   = 0    // prove the slot counts alone
) (
    input wire clk,
    input wire rst_n,
    input wire [9:0] rm_valid,
    input wire [10*2*$clog2(FLT_COUNTERS)-1:0] rm_idx
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam C = FLT_COUNTERS;
  localparam FIW = LK_FLT_IDX_W;
  localparam LANES = 10;
  localparam SLOTS = 2 * LANES;
  localparam DEC_W = 5;

  wire [1:0] probe_any;
  wire flt_mode;

  lk_dis_filter #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .ins_valid(2'b00),
      .ins_idx  ({4 * FIW{1'b0}}),
      .rm_valid (rm_valid),
      .rm_idx   (rm_idx),
      .probe_idx({4 * FIW{1'b0}}),
      .probe_any(probe_any),
      .flt_mode (flt_mode)
  );

  // The started flop gives the model a state bit, without which the PDR engine leaves a
  // property of inputs alone undecided.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // SLOT COUNTS
  // Slot s carries hash s % 2 of removal lane s / 2. A valid slot counts the valid slots
  // with its index, itself included.
  genvar s;
  genvar i;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      if (SLOTS_ONLY) begin : g_count
        reg [DEC_W-1:0] same;
        integer other;

        always @(*) begin
          same = {DEC_W{1'b0}};
          for (other = 0; other < SLOTS; other = other + 1)
          if (rm_valid[s/2] && rm_valid[other/2] && rm_idx[other*FIW+:FIW] == rm_idx[s*FIW+:FIW])
            same = same + 1'b1;
        end

        always @(*) if (started) assert (u_filter.slot_count[s] == same);
      end
    end

    // COUNTER COUNTS
    for (i = 0; i < C; i = i + 1) begin : g_counter
      if (!SLOTS_ONLY) begin : g_count
        reg [DEC_W-1:0] plain;
        reg [DEC_W-1:0] dec;
        integer slot;
        integer plane;

        always @(*) begin
          plain = {DEC_W{1'b0}};
          for (slot = 0; slot < SLOTS; slot = slot + 1)
          if (rm_valid[slot/2] && rm_idx[slot*FIW+:FIW] == i) plain = plain + 1'b1;
          for (plane = 0; plane < DEC_W; plane = plane + 1) dec[plane] = u_filter.dec_sum[plane][i];
        end

        always @(*) if (started) assert (dec == plain);
      end
    end
  endgenerate

endmodule

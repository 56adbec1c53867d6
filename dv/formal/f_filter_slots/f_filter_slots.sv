module f_filter_slots_at #(
    parameter FLT_COUNTERS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire [9:0] rm_valid,
    input wire [10*2*$clog2(FLT_COUNTERS)-1:0] rm_idx
);

  localparam FIW = $clog2(FLT_COUNTERS);
  localparam LANES = 10;
  localparam SLOTS = 2 * LANES;
  localparam DEC_W = 5;

  wire [SLOTS*DEC_W-1:0] slot_count_q;

  lk_dis_rm_count #(
      .LQ_ENTRIES  (8),
      .SQ_ENTRIES  (6),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_rm_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .rm_valid       (rm_valid),
      .rm_idx         (rm_idx),
      .rm_slot_count_q(slot_count_q)
  );

  // LANES OF THE CYCLE BEFORE
  reg [LANES-1:0] valid_q;
  reg [SLOTS*FIW-1:0] idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {LANES{1'b0}};
    else valid_q <= rm_valid;
  end

  always @(posedge clk) idx_q <= rm_idx;

  // PLAIN SLOT COUNTS
  // Slot s carries hash s % 2 of lane s / 2. A valid slot counts the valid slots with its
  // index, itself included, and an invalid slot counts zero.
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      reg [DEC_W-1:0] same;
      integer other;

      always @(*) begin
        same = {DEC_W{1'b0}};
        for (other = 0; other < SLOTS; other = other + 1)
        if (valid_q[s/2] && valid_q[other/2] && idx_q[other*FIW+:FIW] == idx_q[s*FIW+:FIW])
          same = same + 1'b1;
      end

      always @(*) assert (slot_count_q[s*DEC_W+:DEC_W] == same);
    end
  endgenerate

endmodule

module f_filter_slots (
    input wire clk,
    input wire rst_n,
    input wire [9:0] small_valid,
    input wire [10*2*1-1:0] small_idx,
    input wire [9:0] full_valid,
    input wire [10*2*9-1:0] full_idx
);

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // TWO SIZES
  f_filter_slots_at #(
      .FLT_COUNTERS(2)
  ) u_small (
      .clk     (clk),
      .rst_n   (rst_n),
      .rm_valid(small_valid),
      .rm_idx  (small_idx)
  );

  f_filter_slots_at #(
      .FLT_COUNTERS(512)
  ) u_full (
      .clk     (clk),
      .rst_n   (rst_n),
      .rm_valid(full_valid),
      .rm_idx  (full_idx)
  );

endmodule

module f_filter_wiring_at #(
    parameter FLT_COUNTERS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire [4:0] rm_thread,
    input wire [9:0] rm_flt_valid,
    input wire [10*2*$clog2(FLT_COUNTERS)-1:0] rm_flt_idx
);

  localparam LANES = 10;
  localparam IDX_W = 10 * 2 * $clog2(FLT_COUNTERS);

  // Every other input of the unit is left open and made free by the proof script.
  lk_dis #(
      .LQ_ENTRIES  (8),
      .SQ_ENTRIES  (6),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_dis (
      .clk         (clk),
      .rst_n       (rst_n),
      .rm_thread   (rm_thread),
      .rm_flt_valid(rm_flt_valid),
      .rm_flt_idx  (rm_flt_idx)
  );

  // LANES AT EACH COUNT, A CYCLE LATER
  reg [LANES-1:0] counted_valid_q[0:1];
  reg [IDX_W-1:0] counted_idx_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_valid_q[0] <= {LANES{1'b0}};
      counted_valid_q[1] <= {LANES{1'b0}};
    end else begin
      counted_valid_q[0] <= u_dis.g_filter[0].u_rm_count.rm_valid;
      counted_valid_q[1] <= u_dis.g_filter[1].u_rm_count.rm_valid;
    end
  end

  // The index flops have no reset, so they agree from the first clock on.
  reg clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  always @(posedge clk) begin
    counted_idx_q[0] <= u_dis.g_filter[0].u_rm_count.rm_idx;
    counted_idx_q[1] <= u_dis.g_filter[1].u_rm_count.rm_idx;
  end

  // SAME LANES AT EACH FILTER
  // A filter sees the lanes that its slot counts were formed from, and those counts.
  always @(*) begin
    assert (u_dis.g_filter[0].u_filter.rm_valid == counted_valid_q[0]);
    assert (u_dis.g_filter[1].u_filter.rm_valid == counted_valid_q[1]);
    if (clocked) begin
      assert (u_dis.g_filter[0].u_filter.rm_idx == counted_idx_q[0]);
      assert (u_dis.g_filter[1].u_filter.rm_idx == counted_idx_q[1]);
    end
    assert (u_dis.g_filter[0].u_filter.rm_slot_count == u_dis.g_filter[0].u_rm_count.rm_slot_count_q);
    assert (u_dis.g_filter[1].u_filter.rm_slot_count == u_dis.g_filter[1].u_rm_count.rm_slot_count_q);
  end

  // LANES OF ONE THREAD
  // Each count takes exactly the valid lanes of its own thread.
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      assert (u_dis.g_filter[0].u_rm_count.rm_valid[lane] == (rm_flt_valid[lane] && !rm_thread[lane/2]));
      assert (u_dis.g_filter[1].u_rm_count.rm_valid[lane] == (rm_flt_valid[lane] && rm_thread[lane/2]));
    end
    assert (u_dis.g_filter[0].u_rm_count.rm_idx == rm_flt_idx);
    assert (u_dis.g_filter[1].u_rm_count.rm_idx == rm_flt_idx);
  end

endmodule

module f_filter_wiring (
    input wire clk,
    input wire rst_n,
    input wire [4:0] small_thread,
    input wire [9:0] small_valid,
    input wire [10*2*1-1:0] small_idx,
    input wire [4:0] full_thread,
    input wire [9:0] full_valid,
    input wire [10*2*9-1:0] full_idx
);

  // RESET AT THE START
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // TWO SIZES
  f_filter_wiring_at #(
      .FLT_COUNTERS(2)
  ) u_small (
      .clk         (clk),
      .rst_n       (rst_n),
      .rm_thread   (small_thread),
      .rm_flt_valid(small_valid),
      .rm_flt_idx  (small_idx)
  );

  f_filter_wiring_at #(
      .FLT_COUNTERS(512)
  ) u_full (
      .clk         (clk),
      .rst_n       (rst_n),
      .rm_thread   (full_thread),
      .rm_flt_valid(full_valid),
      .rm_flt_idx  (full_idx)
  );

endmodule

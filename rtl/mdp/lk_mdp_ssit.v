// Store set identifier table in register-file copies, with its row sweep.
module lk_mdp_ssit (
    clk,
    rst_n,

    lane_rd_en,
    lane_rd_index,
    lane_entry,

    mnt_rd_en,
    mnt_rd_row,
    mnt_rd_data,
    mnt_wr_en,
    mnt_wr_row,
    mnt_wr_data,
    train_idle,
    sweep_hold,

    reg_ssit_clear_log2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = LK_ALLOC_LANES;
  localparam ENTRY_W = 1 + LK_TID_W + LK_SSID_W;  // valid, thread, set id
  localparam ROW_W = 64;
  localparam ROW_ENTRIES = ROW_W / ENTRY_W;
  localparam SLOT_W = $clog2(ROW_ENTRIES);
  localparam ROWS = LK_SSIT_ENTRIES / ROW_ENTRIES;
  localparam ROW_IDX_W = LK_SSIT_IDX_W - SLOT_W;
  localparam CLEAR_W = LK_CTRL_SSIT_CLEAR_W;
  localparam COUNT_W = (1 << CLEAR_W) - 1;  // longest interval is 2^31 cycles

  input wire clk;
  input wire rst_n;

  input wire [LANES-1:0] lane_rd_en;
  input wire [LANES*LK_SSIT_IDX_W-1:0] lane_rd_index;
  output reg [LANES*ENTRY_W-1:0] lane_entry;  // cycle after the read

  input wire mnt_rd_en;
  input wire [ROW_IDX_W-1:0] mnt_rd_row;
  output wire [ROW_W-1:0] mnt_rd_data;
  input wire mnt_wr_en;
  input wire [ROW_IDX_W-1:0] mnt_wr_row;
  input wire [ROW_W-1:0] mnt_wr_data;
  input wire train_idle;
  output wire sweep_hold;

  input wire [CLEAR_W-1:0] reg_ssit_clear_log2;

  // SWEEP STATE
  reg [COUNT_W-1:0] cycle_count_q;
  reg sweep_active_q;
  reg sweep_pending_q;
  reg [ROW_IDX_W-1:0] sweep_row_q;
  reg blank_q;  // the sweep after reset has not ended
  reg read_blank_q;

  wire [COUNT_W-1:0] interval_mask = ~({COUNT_W{1'b1}} << reg_ssit_clear_log2);
  wire interval_start = (reg_ssit_clear_log2 != {CLEAR_W{1'b0}}) &&
      ((cycle_count_q & interval_mask) == {COUNT_W{1'b0}});
  wire sweep_last = &sweep_row_q;  // ROWS is a power of two

  assign sweep_hold = sweep_active_q | sweep_pending_q;

  // A sweep that falls due while a training is under way waits for it, because the training
  // writes back rows that it read before the sweep.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count_q <= {COUNT_W{1'b0}};
      sweep_active_q <= 1'b1;
      sweep_pending_q <= 1'b0;
      sweep_row_q <= {ROW_IDX_W{1'b0}};
      blank_q <= 1'b1;
      read_blank_q <= 1'b1;
    end else begin
      cycle_count_q <= cycle_count_q + 1'b1;
      read_blank_q  <= blank_q;
      if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_last) begin
          sweep_active_q <= 1'b0;
          blank_q <= 1'b0;
        end
      end else if (sweep_pending_q && train_idle) begin
        sweep_active_q  <= 1'b1;
        sweep_pending_q <= 1'b0;
      end
      if (interval_start && !sweep_active_q && !sweep_pending_q) sweep_pending_q <= 1'b1;
    end
  end

  // WRITE PORT
  wire wr_en = sweep_active_q | mnt_wr_en;
  wire [ROW_IDX_W-1:0] wr_row = sweep_active_q ? sweep_row_q : mnt_wr_row;
  wire [ROW_W-1:0] wr_data = sweep_active_q ? {ROW_W{1'b0}} : mnt_wr_data;

  // WRITE BYPASS
  // The written row is kept for a cycle and replaces the data of a read of that row in the same
  // cycle, because the register files return the old row. The row match is registered with the
  // read to keep the compare off the output path to pred_valid.
  reg [ROW_W-1:0] wr_data_q;
  reg [LANES-1:0] lane_bypass_q;

  always @(posedge clk) begin
    wr_data_q <= wr_data;
  end

  // ONE COPY PER ALLOC LANE
  wire [ LANES*ROW_W-1:0] lane_rd_data;
  reg  [LANES*SLOT_W-1:0] lane_slot_q;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LK_SSIT_IDX_W-1:0] index = lane_rd_index[lane*LK_SSIT_IDX_W+:LK_SSIT_IDX_W];

      lk_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_copy (
          .clk    (clk),
          .rd_en  (lane_rd_en[lane]),
          .rd_addr(index[LK_SSIT_IDX_W-1:SLOT_W]),
          .rd_data(lane_rd_data[lane*ROW_W+:ROW_W]),
          .wr_en  (wr_en),
          .wr_addr(wr_row),
          .wr_data(wr_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) lane_bypass_q[lane] <= 1'b0;
        else lane_bypass_q[lane] <= wr_en && (wr_row == index[LK_SSIT_IDX_W-1:SLOT_W]);
      end

      always @(posedge clk) begin
        lane_slot_q[lane*SLOT_W+:SLOT_W] <= index[SLOT_W-1:0];
      end
    end
  endgenerate

  // ENTRY SELECT
  reg [ROW_W-1:0] row_data;
  reg [ENTRY_W-1:0] entry;
  integer read_lane;

  always @(*) begin
    for (read_lane = 0; read_lane < LANES; read_lane = read_lane + 1) begin
      row_data = lane_rd_data[read_lane*ROW_W+:ROW_W];
      if (lane_bypass_q[read_lane]) row_data = wr_data_q;
      entry = row_data[lane_slot_q[read_lane*SLOT_W+:SLOT_W]*ENTRY_W+:ENTRY_W];
      // Reads see invalid entries until the sweep after reset ends, because the copies are not
      // reset.
      if (read_blank_q) entry[ENTRY_W-1] = 1'b0;
      lane_entry[read_lane*ENTRY_W+:ENTRY_W] = entry;
    end
  end

  // MAINTENANCE COPY
  lk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_maintenance (
      .clk    (clk),
      .rd_en  (mnt_rd_en),
      .rd_addr(mnt_rd_row),
      .rd_data(mnt_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_row),
      .wr_data(wr_data)
  );

endmodule

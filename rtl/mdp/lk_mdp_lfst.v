// Last fetched store table, holding the youngest unresolved store of each store set.
module lk_mdp_lfst #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    wr_valid,
    wr_ssid,
    wr_thread,
    wr_rob,
    wr_sq,

    stc_valid,
    stc_sq,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,

    rd_ssid,
    rd_valid,
    rd_thread,
    rd_rob,
    rd_sq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam LANES = LK_ALLOC_LANES;
  localparam ENTRIES = LK_LFST_ENTRIES;
  localparam JW = LK_SQ_IDX_W;

  input wire clk;
  input wire rst_n;

  input wire wr_valid;
  input wire [LK_SSID_W-1:0] wr_ssid;
  input wire [LK_TID_W-1:0] wr_thread;
  input wire [LK_ROB_W-1:0] wr_rob;
  input wire [JW-1:0] wr_sq;

  input wire stc_valid;
  input wire [JW-1:0] stc_sq;
  input wire [LK_THREADS-1:0] kill_valid;
  input wire [LK_THREADS*LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;
  input wire [LK_ROB_W-1:0] viol_rob;

  input wire [LANES*LK_SSID_W-1:0] rd_ssid;
  output wire [LANES-1:0] rd_valid;
  output wire [LANES*LK_TID_W-1:0] rd_thread;
  output wire [LANES*LK_ROB_W-1:0] rd_rob;
  output wire [LANES*JW-1:0] rd_sq;

  // ENTRIES
  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES*LK_TID_W-1:0] thread_q;
  reg [ENTRIES*LK_ROB_W-1:0] rob_q;
  reg [ENTRIES*JW-1:0] sq_q;

  // RESOLVE AND KILL
  wire [ENTRIES-1:0] wr_hot = {{(ENTRIES - 1) {1'b0}}, wr_valid} << wr_ssid;
  reg [ENTRIES-1:0] valid_d;
  reg [LK_TID_W-1:0] thread;
  reg killed;
  reg resolved;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      thread = thread_q[entry*LK_TID_W+:LK_TID_W];
      killed = lk_rob_killed(
        rob_q[entry*LK_ROB_W+:LK_ROB_W],
        kill_valid[thread],
        kill_rob[thread*LK_ROB_W+:LK_ROB_W],
        viol_kill[thread],
        viol_rob
      );
      // The SQ index alone names the store, because an SQ entry belongs to one thread at a time.
      resolved = stc_valid & (stc_sq == sq_q[entry*JW+:JW]);
      // A new store replaces the entry whatever happens to the store it held.
      valid_d[entry] = valid_q[entry] & ~killed & ~resolved | wr_hot[entry];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {ENTRIES{1'b0}};
    else valid_q <= valid_d;
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      thread_q[wr_ssid*LK_TID_W+:LK_TID_W] <= wr_thread;
      rob_q[wr_ssid*LK_ROB_W+:LK_ROB_W] <= wr_rob;
      sq_q[wr_ssid*JW+:JW] <= wr_sq;
    end
  end

  // LANE READS
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LK_SSID_W-1:0] ssid = rd_ssid[lane*LK_SSID_W+:LK_SSID_W];
      assign rd_valid[lane] = valid_q[ssid];
      assign rd_thread[lane*LK_TID_W+:LK_TID_W] = thread_q[ssid*LK_TID_W+:LK_TID_W];
      assign rd_rob[lane*LK_ROB_W+:LK_ROB_W] = rob_q[ssid*LK_ROB_W+:LK_ROB_W];
      assign rd_sq[lane*JW+:JW] = sq_q[ssid*JW+:JW];
    end
  endgenerate

endmodule

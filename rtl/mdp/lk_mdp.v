// Memory dependence predictor with store sets, trained by ordering violations.
module lk_mdp #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_valid,
    alloc_thread,
    alloc_kind,
    alloc_rob,
    alloc_pc,
    alloc_ready,
    alloc_sq,
    pred_valid,
    pred_sq,

    stc_valid,
    stc_sq,
    kill_valid,
    kill_rob,
    viol_kill,
    viol_rob,

    dis_viol_valid,
    dis_viol_thread,
    dis_viol_pc,
    dis_viol_store,
    dis_viol_sq,

    reg_mdp_enable,
    reg_ssit_clear_log2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam LANES = LK_ALLOC_LANES;
  localparam JW = LK_SQ_IDX_W;
  localparam ENTRY_W = 1 + LK_TID_W + LK_SSID_W;
  localparam ROW_W = 64;
  localparam SLOT_W = $clog2(ROW_W / ENTRY_W);
  localparam ROW_IDX_W = LK_SSIT_IDX_W - SLOT_W;

  input wire clk;
  input wire rst_n;

  input wire [LANES-1:0] alloc_valid;
  input wire [LANES*LK_TID_W-1:0] alloc_thread;
  input wire [LANES*LK_KIND_W-1:0] alloc_kind;
  input wire [LANES*LK_ROB_W-1:0] alloc_rob;
  input wire [LANES*LK_PC_W-1:0] alloc_pc;
  input wire [LK_THREADS-1:0] alloc_ready;
  input wire [LANES*JW-1:0] alloc_sq;
  output reg [LANES-1:0] pred_valid;
  output reg [LANES*JW-1:0] pred_sq;

  input wire stc_valid;
  input wire [JW-1:0] stc_sq;
  input wire [LK_THREADS-1:0] kill_valid;  // core flush per thread
  input wire [LK_THREADS*LK_ROB_W-1:0] kill_rob;
  input wire [LK_THREADS-1:0] viol_kill;  // violation per thread
  input wire [LK_ROB_W-1:0] viol_rob;

  input wire dis_viol_valid;
  input wire [LK_TID_W-1:0] dis_viol_thread;
  input wire [LK_PC_W-1:0] dis_viol_pc;
  input wire dis_viol_store;  // the violation comes from a store's check
  input wire [JW-1:0] dis_viol_sq;

  input wire reg_mdp_enable;
  input wire [LK_CTRL_SSIT_CLEAR_W-1:0] reg_ssit_clear_log2;

  // ALLOC STAGE
  wire [LANES*LK_SSIT_IDX_W-1:0] alloc_index;
  reg [LANES-1:0] alloc_transfer;
  reg [LANES-1:0] alloc_load;
  reg [LANES-1:0] alloc_resolving;  // a store-kind op that will see a store complete
  reg [LANES-1:0] alloc_killed;
  reg [LK_TID_W-1:0] lane_thread;
  reg [LK_KIND_W-1:0] lane_kind;
  integer lane;

  genvar hash_lane;
  generate
    for (hash_lane = 0; hash_lane < LANES; hash_lane = hash_lane + 1) begin : g_hash
      lk_mdp_hash u_hash (
          .pc   (alloc_pc[hash_lane*LK_PC_W+:LK_PC_W]),
          .index(alloc_index[hash_lane*LK_SSIT_IDX_W+:LK_SSIT_IDX_W])
      );
    end
  endgenerate

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_thread = alloc_thread[lane*LK_TID_W+:LK_TID_W];
      lane_kind = alloc_kind[lane*LK_KIND_W+:LK_KIND_W];
      alloc_transfer[lane] = alloc_valid[lane] & alloc_ready[lane_thread];
      alloc_load[lane] = lane_kind == LK_KIND_LOAD;
      alloc_resolving[lane] = (lane_kind == LK_KIND_STORE) | (lane_kind == LK_KIND_LR) |
          (lane_kind == LK_KIND_SC) | (lane_kind == LK_KIND_AMO);
      // A violation can kill lanes of its thread in the cycle they transfer.
      alloc_killed[lane] = lk_rob_killed(
        alloc_rob[lane*LK_ROB_W+:LK_ROB_W],
        kill_valid[lane_thread],
        kill_rob[lane_thread*LK_ROB_W+:LK_ROB_W],
        viol_kill[lane_thread],
        viol_rob
      );
    end
  end

  // PREDICTION STAGE REGISTERS
  reg [LANES-1:0] load_q;
  reg [LANES-1:0] store_q;
  reg [LANES*LK_TID_W-1:0] thread_q;
  reg [LANES*LK_ROB_W-1:0] rob_q;
  reg [LANES*JW-1:0] sq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q  <= {LANES{1'b0}};
      store_q <= {LANES{1'b0}};
    end else begin
      load_q  <= alloc_transfer & ~alloc_killed & alloc_load;
      store_q <= alloc_transfer & ~alloc_killed & alloc_resolving;
    end
  end

  always @(posedge clk) begin
    thread_q <= alloc_thread;
    rob_q <= alloc_rob;
    sq_q <= alloc_sq;
  end

  // STORE INDEX PER SQ ENTRY
  // The store's SSIT index is kept from its alloc, because a violation names the store by SQ entry.
  reg [LK_SSIT_IDX_W-1:0] store_index_q[0:SQ_ENTRIES-1];
  integer write_lane;

  always @(posedge clk) begin
    for (write_lane = 0; write_lane < LANES; write_lane = write_lane + 1) begin
      if (alloc_transfer[write_lane] && !alloc_load[write_lane])
        store_index_q[alloc_sq[write_lane*JW+:JW]] <=
            alloc_index[write_lane*LK_SSIT_IDX_W+:LK_SSIT_IDX_W];
    end
  end

  // SSIT
  wire [LANES*ENTRY_W-1:0] lane_entry;
  wire mnt_rd_en;
  wire [ROW_IDX_W-1:0] mnt_rd_row;
  wire [ROW_W-1:0] mnt_rd_data;
  wire mnt_wr_en;
  wire [ROW_IDX_W-1:0] mnt_wr_row;
  wire [ROW_W-1:0] mnt_wr_data;
  wire train_idle;
  wire sweep_hold;

  lk_mdp_ssit u_ssit (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_rd_en         (alloc_valid),
      .lane_rd_index      (alloc_index),
      .lane_entry         (lane_entry),
      .mnt_rd_en          (mnt_rd_en),
      .mnt_rd_row         (mnt_rd_row),
      .mnt_rd_data        (mnt_rd_data),
      .mnt_wr_en          (mnt_wr_en),
      .mnt_wr_row         (mnt_wr_row),
      .mnt_wr_data        (mnt_wr_data),
      .train_idle         (train_idle),
      .sweep_hold         (sweep_hold),
      .reg_ssit_clear_log2(reg_ssit_clear_log2)
  );

  // TRAINING
  wire [SQ_ENTRIES-1:0] viol_sq_hot = {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << dis_viol_sq;
  wire [LK_SSIT_IDX_W-1:0] viol_load_index;
  reg [LK_SSIT_IDX_W-1:0] viol_store_index;
  integer sq_entry;

  always @(*) begin
    viol_store_index = {LK_SSIT_IDX_W{1'b0}};
    for (sq_entry = 0; sq_entry < SQ_ENTRIES; sq_entry = sq_entry + 1) begin
      if (viol_sq_hot[sq_entry]) viol_store_index = store_index_q[sq_entry];
    end
  end

  lk_mdp_hash u_viol_hash (
      .pc   (dis_viol_pc),
      .index(viol_load_index)
  );

  lk_mdp_train u_train (
      .clk             (clk),
      .rst_n           (rst_n),
      .viol_valid      (dis_viol_valid & dis_viol_store),
      .viol_thread     (dis_viol_thread),
      .viol_load_index (viol_load_index),
      .viol_store_index(viol_store_index),
      .mnt_rd_en       (mnt_rd_en),
      .mnt_rd_row      (mnt_rd_row),
      .mnt_rd_data     (mnt_rd_data),
      .mnt_wr_en       (mnt_wr_en),
      .mnt_wr_row      (mnt_wr_row),
      .mnt_wr_data     (mnt_wr_data),
      .train_idle      (train_idle),
      .sweep_hold      (sweep_hold)
  );

  // SET OF EACH LANE
  reg [LANES-1:0] lane_in_set;
  reg [LANES*LK_SSID_W-1:0] lane_ssid;
  reg [ENTRY_W-1:0] entry;
  integer set_lane;

  always @(*) begin
    for (set_lane = 0; set_lane < LANES; set_lane = set_lane + 1) begin
      entry = lane_entry[set_lane*ENTRY_W+:ENTRY_W];
      lane_in_set[set_lane] = entry[ENTRY_W-1] &
          (entry[LK_SSID_W+:LK_TID_W] == thread_q[set_lane*LK_TID_W+:LK_TID_W]);
      lane_ssid[set_lane*LK_SSID_W+:LK_SSID_W] = entry[LK_SSID_W-1:0];
    end
  end

  // LFST
  wire [LANES-1:0] lfst_valid;
  wire [LANES*LK_TID_W-1:0] lfst_thread;
  wire [LANES*LK_ROB_W-1:0] lfst_rob;
  wire [LANES*JW-1:0] lfst_sq;
  reg lfst_wr_valid;
  reg [LK_SSID_W-1:0] lfst_wr_ssid;
  reg [LK_TID_W-1:0] lfst_wr_thread;
  reg [LK_ROB_W-1:0] lfst_wr_rob;
  reg [JW-1:0] lfst_wr_sq;
  reg [LK_TID_W-1:0] store_thread;
  reg [LK_ROB_W-1:0] store_rob;
  reg store_killed;
  integer store_lane;

  // A store whose own kill arrives in this cycle must not enter, or the LFST would name an SQ
  // entry after it has been freed.
  always @(*) begin
    lfst_wr_valid  = 1'b0;
    lfst_wr_ssid   = {LK_SSID_W{1'b0}};
    lfst_wr_thread = {LK_TID_W{1'b0}};
    lfst_wr_rob    = {LK_ROB_W{1'b0}};
    lfst_wr_sq     = {JW{1'b0}};
    for (store_lane = 0; store_lane < LANES; store_lane = store_lane + 1) begin
      store_thread = thread_q[store_lane*LK_TID_W+:LK_TID_W];
      store_rob = rob_q[store_lane*LK_ROB_W+:LK_ROB_W];
      store_killed = lk_rob_killed(
        store_rob,
        kill_valid[store_thread],
        kill_rob[store_thread*LK_ROB_W+:LK_ROB_W],
        viol_kill[store_thread],
        viol_rob
      );
      if (store_q[store_lane] && lane_in_set[store_lane] && !store_killed) begin
        lfst_wr_valid  = 1'b1;
        lfst_wr_ssid   = lane_ssid[store_lane*LK_SSID_W+:LK_SSID_W];
        lfst_wr_thread = store_thread;
        lfst_wr_rob    = store_rob;
        lfst_wr_sq     = sq_q[store_lane*JW+:JW];
      end
    end
  end

  lk_mdp_lfst #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_lfst (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (lfst_wr_valid),
      .wr_ssid   (lfst_wr_ssid),
      .wr_thread (lfst_wr_thread),
      .wr_rob    (lfst_wr_rob),
      .wr_sq     (lfst_wr_sq),
      .stc_valid (stc_valid),
      .stc_sq    (stc_sq),
      .kill_valid(kill_valid),
      .kill_rob  (kill_rob),
      .viol_kill (viol_kill),
      .viol_rob  (viol_rob),
      .rd_ssid   (lane_ssid),
      .rd_valid  (lfst_valid),
      .rd_thread (lfst_thread),
      .rd_rob    (lfst_rob),
      .rd_sq     (lfst_sq)
  );

  // PREDICTION
  // A store of the same thread and set in a lower lane takes precedence over the LFST, because it
  // is younger than any store there and has not been written yet.
  reg group_hit;
  reg lfst_hit;
  reg [JW-1:0] group_sq;
  reg [LK_TID_W-1:0] load_thread;
  reg [LK_SSID_W-1:0] load_ssid;
  integer older_lane;
  integer load_lane;

  always @(*) begin
    pred_valid = {LANES{1'b0}};
    pred_sq = {LANES * JW{1'b0}};
    for (load_lane = 0; load_lane < LANES; load_lane = load_lane + 1) begin
      load_thread = thread_q[load_lane*LK_TID_W+:LK_TID_W];
      load_ssid = lane_ssid[load_lane*LK_SSID_W+:LK_SSID_W];
      group_hit = 1'b0;
      group_sq = sq_q[0+:JW];
      for (older_lane = 0; older_lane < load_lane; older_lane = older_lane + 1) begin
        if (store_q[older_lane] && lane_in_set[older_lane] &&
            thread_q[older_lane*LK_TID_W+:LK_TID_W] == load_thread &&
            lane_ssid[older_lane*LK_SSID_W+:LK_SSID_W] == load_ssid) begin
          group_hit = 1'b1;
          group_sq  = sq_q[older_lane*JW+:JW];
        end
      end
      lfst_hit = lfst_valid[load_lane] &
          (lfst_thread[load_lane*LK_TID_W+:LK_TID_W] == load_thread) &
          lk_rob_older(lfst_rob[load_lane*LK_ROB_W+:LK_ROB_W], rob_q[load_lane*LK_ROB_W+:LK_ROB_W]);
      pred_valid[load_lane] = reg_mdp_enable & load_q[load_lane] & lane_in_set[load_lane] &
          (group_hit | lfst_hit);
      pred_sq[load_lane*JW+:JW] = group_hit ? group_sq : lfst_sq[load_lane*JW+:JW];
    end
  end

endmodule

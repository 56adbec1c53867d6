// Bound checker of the dependence predictor.
module lk_mdp_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [1:0] alloc_ready,
    input logic [3:0] pred_valid,
    input logic stc_valid,
    input logic [$clog2(SQ_ENTRIES)-1:0] stc_sq,
    input logic [4*$clog2(SQ_ENTRIES)-1:0] sq_q,
    input logic reg_mdp_enable,
    input logic [3:0] load_q,
    input logic [3:0] store_q,
    input logic lfst_wr_valid,
    input logic [63:0] lfst_valid,
    input logic [64*$clog2(SQ_ENTRIES)-1:0] lfst_sq,
    input logic [63:0] lfst_thread,
    input logic [2:0] fifo_count,
    input logic [1:0] fifo_head,
    input logic [1:0] fifo_tail,
    input logic fifo_push,
    input logic fifo_pop,
    input logic [1:0] train_state,
    input logic mnt_wr_en,
    input logic mnt_rd_en,
    input logic sweep_active,
    input logic sweep_pending,
    input logic blank,
    input logic train_idle
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam JW = LK_SQ_IDX_W;

  // PREDICTION RULES
  a_pred_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_mdp_enable |-> pred_valid == 4'b0);

  logic [3:0] load_transfer;
  always_comb begin
    for (int lane = 0; lane < 4; lane++)
    load_transfer[lane] = alloc_valid[lane] && alloc_ready[alloc_thread[lane]] &&
        alloc_kind[lane*3+:3] == LK_KIND_LOAD;
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_pred_after_load :
    assert property (@(posedge clk) disable iff (!rst_n) pred_valid[lane] |-> $past(
        load_transfer[lane]
    ));
    a_pred_needs_load :
    assert property (@(posedge clk) disable iff (!rst_n) pred_valid[lane] |-> load_q[lane]);
  end

  a_one_store_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_q));
  // A store complete comes at least five cycles after the alloc, so it never meets the store's
  // own LFST write.
  for (genvar lane = 0; lane < 4; lane++) begin : g_store_lane
    a_stc_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_q[lane] && stc_valid |-> stc_sq != sq_q[lane*JW+:JW]);
  end
  a_lfst_write_by_store :
  assert property (@(posedge clk) disable iff (!rst_n) lfst_wr_valid |-> store_q != 4'b0);

  // A second live entry naming one SQ entry would outlive its store.
  function automatic bit lfst_unique();
    for (int a = 0; a < 64; a++) begin
      for (int b = a + 1; b < 64; b++) begin
        if (lfst_valid[a] && lfst_valid[b] && lfst_thread[a] == lfst_thread[b] &&
            lfst_sq[a*JW+:JW] == lfst_sq[b*JW+:JW])
          return 0;
      end
    end
    return 1;
  endfunction

  a_lfst_unique :
  assert property (@(posedge clk) disable iff (!rst_n) lfst_unique());

  // TRAINING FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd4);
  a_fifo_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count[1:0] == 2'(fifo_tail - fifo_head));
  a_fifo_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != 3'd0);
  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_count != 3'd4);

  // SSIT WRITERS
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_active && mnt_wr_en));
  a_trainer_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_active && mnt_rd_en));
  a_training_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_pop |-> !sweep_active && !sweep_pending);
  a_sweep_after_training :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sweep_active) |-> $past(train_idle));
  a_trainer_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_state == 2'd1 |=> train_state == 2'd2 ##1 train_state inside {2'd0, 2'd3});
  a_blank_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) blank |-> sweep_active);

  // RESET
  // Sampled at the falling edge, because the registers take their reset value at the first
  // rising edge of a run.
  a_pred_in_reset :
  assert property (@(negedge clk) !rst_n |-> pred_valid == 4'b0);
  a_sweep_from_reset :
  assert property (@(posedge clk) !$past(rst_n) && rst_n |-> blank && sweep_active);

endmodule

bind lk_mdp lk_mdp_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_mdp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid   (alloc_valid),
    .alloc_thread  (alloc_thread),
    .alloc_kind    (alloc_kind),
    .alloc_ready   (alloc_ready),
    .pred_valid    (pred_valid),
    .stc_valid     (stc_valid),
    .stc_sq        (stc_sq),
    .sq_q          (sq_q),
    .reg_mdp_enable(reg_mdp_enable),
    .load_q        (load_q),
    .store_q       (store_q),
    .lfst_wr_valid (lfst_wr_valid),
    .lfst_valid    (u_lfst.valid_q),
    .lfst_sq       (u_lfst.sq_q),
    .lfst_thread   (u_lfst.thread_q),
    .fifo_count    (u_train.fifo_count_q),
    .fifo_head     (u_train.fifo_head_q),
    .fifo_tail     (u_train.fifo_tail_q),
    .fifo_push     (u_train.fifo_push),
    .fifo_pop      (u_train.fifo_pop),
    .train_state   (u_train.state_q),
    .mnt_wr_en     (mnt_wr_en),
    .mnt_rd_en     (mnt_rd_en),
    .sweep_active  (u_ssit.sweep_active_q),
    .sweep_pending (u_ssit.sweep_pending_q),
    .blank         (u_ssit.blank_q),
    .train_idle    (train_idle)
);

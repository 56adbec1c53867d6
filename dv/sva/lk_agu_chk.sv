// Bound checkers of the AGU.
module lk_agu_pipe_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic own_upper,
    input logic own_rei,
    input logic ld_valid,
    input logic ld_thread,
    input logic [1:0] ld_ready,
    input logic [1:0] kill_valid,
    input logic [15:0] kill_rob,
    input logic valid_s1,
    input logic thread_s1,
    input logic [7:0] rob_s1,
    input logic [$clog2(LQ_ENTRIES)-1:0] lq_s1,
    input logic split_s1,
    input logic half_s1,
    input logic valid_s2,
    input logic thread_s2,
    input logic [7:0] rob_s2,
    input logic valid_s3,
    input logic thread_s3,
    input logic [7:0] rob_s3,
    input logic valid_s4,
    input logic [7:0] rob_s4,
    input logic [$clog2(LQ_ENTRIES)-1:0] lq_s4,
    input logic split_s4,
    input logic half_s4
);

  function automatic logic killed(logic [1:0] kv, logic [15:0] kr, logic thread, logic [7:0] rob);
    logic [7:0] distance;
    distance = rob - kr[thread*8+:8];
    return kv[thread] && !distance[7];
  endfunction

  // WRITEBACK CYCLE
  // loads alive since stage 1
  logic [3:0] alive;
  logic [7:0] alive_rob[4];
  logic [$clog2(LQ_ENTRIES)-1:0] alive_lq[4];
  logic alive_thread[4];
  logic alive_split[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 4'b0000;
    else begin
      alive[0] <= valid_s1 && !half_s1 && !killed(kill_valid, kill_rob, thread_s1, rob_s1);
      for (int depth = 1; depth < 4; depth++)
      alive[depth] <= alive[depth-1] && !killed(
          kill_valid, kill_rob, alive_thread[depth-1], alive_rob[depth-1]
      );
    end
  end

  always_ff @(posedge clk) begin
    alive_rob[0] <= rob_s1;
    alive_lq[0] <= lq_s1;
    alive_thread[0] <= thread_s1;
    alive_split[0] <= split_s1;
    for (int depth = 1; depth < 4; depth++) begin
      alive_rob[depth] <= alive_rob[depth-1];
      alive_lq[depth] <= alive_lq[depth-1];
      alive_thread[depth] <= alive_thread[depth-1];
      alive_split[depth] <= alive_split[depth-1];
    end
  end

  // A load entering stage 1 in c reaches its final stage 4 in c+3, or c+4
  // for a split, unless a kill of its range comes before.
  a_wb_unsplit :
  assert property (@(posedge clk) disable iff (!rst_n)
      alive[2] && !alive_split[2] |-> valid_s4 && !split_s4 && rob_s4 == alive_rob[2] &&
      lq_s4 == alive_lq[2]);

  a_wb_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      alive[3] && alive_split[3] |-> valid_s4 && split_s4 && half_s4 && rob_s4 == alive_rob[3] &&
      lq_s4 == alive_lq[3]);

  // SPLIT SLOTS
  a_upper_follows :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && split_s1 && !half_s1 && !killed(
      kill_valid, kill_rob, thread_s1, rob_s1
  ) |=> valid_s1 && half_s1);

  a_upper_has_lower :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && half_s1 |-> $past(
      valid_s1 && split_s1 && !half_s1
  ) && rob_s1 == $past(
      rob_s1
  ) && lq_s1 == $past(
      lq_s1
  ));

  // NO TRANSFER WHILE NOT READY
  a_owned_slot_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) own_upper || own_rei |-> ld_ready == 2'b00);

  a_core_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s1 && !own_upper && !own_rei |-> ld_valid && ld_ready[ld_thread]);

  // KILL ONLY IN RANGE AND THREAD
  a_s1_kill :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |=> valid_s2 == !$past(
      killed(kill_valid, kill_rob, thread_s1, rob_s1)
  ));

  a_s2_kill :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |=> valid_s3 == !$past(
      killed(kill_valid, kill_rob, thread_s2, rob_s2)
  ));

  a_s3_kill :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |=> valid_s4 == !$past(
      killed(kill_valid, kill_rob, thread_s3, rob_s3)
  ));

  a_kill_other_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && !kill_valid[thread_s2] |=> valid_s3);

  // FLUSH ISOLATION
  // A load of the thread without a kill moves on with its own fields, whatever the other
  // thread's kill.
  a_s1_other_thread_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s1 && kill_valid != 2'b00 && !kill_valid[thread_s1] |=>
      valid_s2 && thread_s2 == $past(thread_s1) && rob_s2 == $past(rob_s1));

  a_s2_other_thread_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && kill_valid != 2'b00 && !kill_valid[thread_s2] |=>
      valid_s3 && thread_s3 == $past(thread_s2) && rob_s3 == $past(rob_s2));

  a_s3_other_thread_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3 && kill_valid != 2'b00 && !kill_valid[thread_s3] |=>
      valid_s4 && rob_s4 == $past(rob_s3));

endmodule

module lk_agu_ready_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] ld_ready,
    input logic [3:0] ready_d
);

  // READIES ARE REGISTERS
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> ld_ready == $past(ready_d));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ld_ready == 4'b0000);

endmodule

module lk_agu_sta_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic own_upper_q,
    input logic own_rei_q,
    input logic [1:0] sta_ready,
    input logic sta_valid,
    input logic sta_thread,
    input logic split_lower_s1,
    input logic rei_take,
    input logic valid_s1,
    input logic half_s1,
    input logic kill_s1,
    input logic sta_s1_valid,
    input logic [1:0] kill_valid,
    input logic valid_s2,
    input logic thread_s2,
    input logic valid_s3
);

  a_sta_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> sta_ready == {2{$past(
      !split_lower_s1 && !rei_take
  )}});

  a_sta_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> sta_ready == 2'b00);

  a_sta_owned_slot :
  assert property (@(posedge clk) disable iff (!rst_n) own_upper_q || own_rei_q |-> sta_ready == 2'b00);

  a_sta_core_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s1 && !own_upper_q && !own_rei_q |-> sta_valid && sta_ready[sta_thread]);

  a_sta_upper_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_lower_s1 && !kill_s1 |=> valid_s1 && half_s1);

  a_sta_killed_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) kill_s1 |-> !sta_s1_valid);

  a_sta_kill_other_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && !kill_valid[thread_s2] |=> valid_s3);

endmodule

bind lk_agu_ld_pipe lk_agu_pipe_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_agu_pipe_chk (.*);

bind lk_agu_ready lk_agu_ready_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_agu_ready_chk (.*);

bind lk_agu_sta lk_agu_sta_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_agu_sta_chk (.*);

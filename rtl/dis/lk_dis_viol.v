// Violation choice of both threads.
module lk_dis_viol #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    kill_valid,
    kill_rob,

    store_hot,
    store_sq,
    scam_hit,
    scam_ld_rob,
    scam_ld_pc,

    result_valid,
    result_slot,
    result_thread,
    lcam_hit,
    lcam_ld_rob,
    lcam_ld_pc,
    line_done,

    dis_viol_valid,
    dis_viol_thread,
    dis_viol_kill,
    dis_viol_rob,
    dis_viol_pc,
    dis_viol_store,
    dis_viol_sq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam T = LK_THREADS;
  localparam Q = LK_PROBE_QUEUE;
  localparam SLOT_W = $clog2(LK_PROBE_QUEUE);
  localparam RW = LK_ROB_W;
  localparam JW = LK_SQ_IDX_W;

  input wire clk;
  input wire rst_n;

  input wire [T-1:0] kill_valid;
  input wire [T*RW-1:0] kill_rob;

  input wire [T-1:0] store_hot;  // store result per thread
  input wire [JW-1:0] store_sq;
  input wire scam_hit;
  input wire [RW-1:0] scam_ld_rob;
  input wire [LK_PC_W-1:0] scam_ld_pc;

  input wire result_valid;
  input wire [SLOT_W-1:0] result_slot;
  input wire [LK_TID_W-1:0] result_thread;
  input wire lcam_hit;
  input wire [RW-1:0] lcam_ld_rob;
  input wire [LK_PC_W-1:0] lcam_ld_pc;
  output reg [Q-1:0] line_done;

  output wire dis_viol_valid;
  output wire [LK_TID_W-1:0] dis_viol_thread;
  output reg [T-1:0] dis_viol_kill;
  output reg [RW-1:0] dis_viol_rob;
  output reg [LK_PC_W-1:0] dis_viol_pc;
  output reg dis_viol_store;
  output wire [JW-1:0] dis_viol_sq;

  integer thread;

  // KILLS OF THE LAST CYCLE
  // The CAMs judged the LQ before the kill of their cycle took effect, so a
  // result naming a load that kill removed is dropped.
  reg [T-1:0] kill_valid_q;
  reg [T*RW-1:0] kill_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_valid_q <= {T{1'b0}};
    else kill_valid_q <= kill_valid;
  end

  always @(posedge clk) kill_rob_q <= kill_rob;

  // Both threads' kills are checked and the result's thread picks one after,
  // which keeps the thread select out of the compares.
  reg [T-1:0] store_covered;
  reg [T-1:0] line_covered;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      store_covered[thread] = kill_valid_q[thread] &&
          lk_rob_at_or_after(scam_ld_rob, kill_rob_q[thread*RW+:RW]);
      line_covered[thread] = kill_valid_q[thread] &&
          lk_rob_at_or_after(lcam_ld_rob, kill_rob_q[thread*RW+:RW]);
    end
  end

  wire [T-1:0] store_mine = {T{scam_hit}} & store_hot & ~store_covered;
  wire store_ok = |store_mine;
  wire line_ok = result_valid && lcam_hit && !line_covered[result_thread];

  // HELD LINE VIOLATIONS
  reg [T-1:0] hold_valid_q;
  reg [RW-1:0] hold_rob_q[0:T-1];
  reg [LK_PC_W-1:0] hold_pc_q[0:T-1];
  reg [Q-1:0] hold_slots_q[0:T-1];
  reg rr_q;  // thread that goes first when both hold a line violation

  // CANDIDATES PER THREAD
  // A line result joins its thread's held one, and the older load stands for
  // both. A store violation takes its thread's report ahead of that load, and
  // the line violation stays held unless the store's flush covers its load.
  reg [T-1:0] line_valid;
  reg [T-1:0] line_new;  // the line result stands for the thread's line violations
  reg [RW-1:0] line_rob[0:T-1];
  reg [LK_PC_W-1:0] line_pc[0:T-1];
  reg [Q-1:0] line_slots[0:T-1];
  reg [Q-1:0] result_hot;
  reg [T-1:0] result_mine;
  reg [T-1:0] result_over_hold;

  always @(*) begin
    result_hot = {Q{1'b0}};
    result_hot[result_slot] = 1'b1;
    for (thread = 0; thread < T; thread = thread + 1) begin
      result_mine[thread] = line_ok && result_thread == thread[LK_TID_W-1:0];
      result_over_hold[thread] = lk_rob_at_or_after(hold_rob_q[thread], lcam_ld_rob);

      line_new[thread] = result_mine[thread] && (!hold_valid_q[thread] || result_over_hold[thread]);
      line_valid[thread] = hold_valid_q[thread] || result_mine[thread];
      line_rob[thread] = line_new[thread] ? lcam_ld_rob : hold_rob_q[thread];
      line_pc[thread] = line_new[thread] ? lcam_ld_pc : hold_pc_q[thread];
      line_slots[thread] = (hold_valid_q[thread] ? hold_slots_q[thread] : {Q{1'b0}}) |
          (result_mine[thread] ? result_hot : {Q{1'b0}});
    end
  end

  // CHOICE
  // A store violation goes out in its S5, because the store completes in that
  // cycle and the core could commit the stale load next. Line violations can
  // wait, because their pending search holds the stale loads. The line report
  // is chosen ahead of the store result, so the late hit only steers the last
  // select.
  reg [T-1:0] line_hot;
  reg [RW-1:0] line_pick_rob;
  reg [LK_PC_W-1:0] line_pick_pc;

  always @(*) begin
    line_hot[0]   = line_valid[0] && (!line_valid[1] || !rr_q);
    line_hot[1]   = line_valid[1] && (!line_valid[0] || rr_q);
    line_pick_rob = {RW{1'b0}};
    line_pick_pc  = {LK_PC_W{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      line_pick_rob = line_pick_rob | ({RW{line_hot[thread]}} & line_rob[thread]);
      line_pick_pc  = line_pick_pc | ({LK_PC_W{line_hot[thread]}} & line_pc[thread]);
    end

    dis_viol_kill = store_mine | ({T{!store_ok}} & line_hot);
    dis_viol_rob = store_ok ? scam_ld_rob : line_pick_rob;
    dis_viol_pc = store_ok ? scam_ld_pc : line_pick_pc;
    dis_viol_store = store_ok;
  end

  assign dis_viol_valid = |dis_viol_kill;
  assign dis_viol_thread = dis_viol_kill[1];
  assign dis_viol_sq = dis_viol_store ? store_sq : {JW{1'b0}};

  // HOLD UPDATE AND FINISHED SEARCHES
  // A search ends when its result is reported, when a reported violation of
  // its thread flushes its load, or when a kill removes that load. The store
  // compares against the line result and the held load run beside the merge.
  reg store_covers_result;
  reg [T-1:0] store_covers_hold;
  reg [T-1:0] line_reported;
  reg [T-1:0] line_covered_by_store;
  reg [T-1:0] hold_keep;

  always @(*) begin
    store_covers_result = lk_rob_at_or_after(lcam_ld_rob, scam_ld_rob);
    line_done = (result_valid && !line_ok) ? result_hot : {Q{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      store_covers_hold[thread] = lk_rob_at_or_after(hold_rob_q[thread], scam_ld_rob);
      line_reported[thread] = !store_ok && line_hot[thread];
      line_covered_by_store[thread] = store_mine[thread] &&
          (line_new[thread] ? store_covers_result : store_covers_hold[thread]);
      hold_keep[thread] = line_valid[thread] && !line_reported[thread] &&
          !line_covered_by_store[thread] &&
          !(kill_valid[thread] && lk_rob_at_or_after(line_rob[thread], kill_rob[thread*RW+:RW]));
      if (line_valid[thread] && !hold_keep[thread]) line_done = line_done | line_slots[thread];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {T{1'b0}};
      rr_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_keep;
      if (!store_ok && (&line_valid)) rr_q <= ~rr_q;
    end
  end

  always @(posedge clk) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      hold_rob_q[thread]   <= line_rob[thread];
      hold_pc_q[thread]    <= line_pc[thread];
      hold_slots_q[thread] <= line_slots[thread];
    end
  end

endmodule

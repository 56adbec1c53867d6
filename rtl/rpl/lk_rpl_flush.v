// Flush controller merging the core flush with the violation flush per thread.
module lk_rpl_flush (
    flush_valid,
    flush_thread,
    flush_rob,

    dis_viol_valid,
    dis_viol_thread,
    dis_viol_rob,
    dis_viol_pc,

    kill_valid,
    kill_rob,
    core_kill,
    viol_kill,

    viol_valid,
    viol_thread,
    viol_rob,
    viol_pc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  input wire flush_valid;
  input wire [LK_TID_W-1:0] flush_thread;
  input wire [LK_ROB_W-1:0] flush_rob;

  input wire dis_viol_valid;
  input wire [LK_TID_W-1:0] dis_viol_thread;
  input wire [LK_ROB_W-1:0] dis_viol_rob;
  input wire [LK_PC_W-1:0] dis_viol_pc;

  output reg [LK_THREADS-1:0] kill_valid;
  output reg [LK_THREADS*LK_ROB_W-1:0] kill_rob;
  output reg [LK_THREADS-1:0] core_kill;  // core flush of the thread
  output reg [LK_THREADS-1:0] viol_kill;  // violation of the thread

  output wire viol_valid;
  output wire [LK_TID_W-1:0] viol_thread;
  output wire [LK_ROB_W-1:0] viol_rob;
  output wire [LK_PC_W-1:0] viol_pc;

  // MERGE PER THREAD
  // The core flush wins the ROB id when it is at or before the violation.
  wire flush_first = lk_rob_at_or_after(dis_viol_rob, flush_rob);

  integer thread;
  reg core_hit;
  reg viol_hit;

  always @(*) begin
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin
      core_hit = flush_valid && (flush_thread == thread[LK_TID_W-1:0]);
      viol_hit = dis_viol_valid && (dis_viol_thread == thread[LK_TID_W-1:0]);
      core_kill[thread] = core_hit;
      viol_kill[thread] = viol_hit;
      kill_valid[thread] = core_hit || viol_hit;
      kill_rob[thread*LK_ROB_W+:LK_ROB_W] =
          (core_hit && (!viol_hit || flush_first)) ? flush_rob : dis_viol_rob;
    end
  end

  // VIOLATION REPORT
  assign viol_valid = dis_viol_valid;
  assign viol_thread = dis_viol_thread;
  assign viol_rob = dis_viol_rob;
  assign viol_pc = dis_viol_pc;

endmodule

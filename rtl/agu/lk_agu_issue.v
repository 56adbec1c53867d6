// Stage 1 slot owners of both load pipes and their re-issue registers.
module lk_agu_issue #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    s1_split_lower,
    kill_valid,
    kill_rob,

    rpl_rei_valid,
    rpl_rei_thread,
    rpl_rei_rob,
    rpl_rei_lq,
    rpl_rei_epoch,
    rpl_rei_va,
    rpl_rei_size,
    rpl_rei_signed,
    rpl_rei_split,
    agu_rei_ready,

    lq_rei_valid,
    lq_rei_thread,
    lq_rei_lq,
    lq_rei_epoch,
    lq_rei_rob,
    lq_rei_va,
    lq_rei_size,
    lq_rei_signed,
    lq_rei_split,
    agu_lq_rei_ready,
    lq_rei_room,

    lq_take,
    core_free,
    rei_next,
    rei_next_thread,

    own_upper_q,
    own_rei_q,
    rei_valid_q,
    rei_thread_q,
    rei_rob_q,
    rei_lq_q,
    rei_epoch_q,
    rei_va_q,
    rei_size_q,
    rei_signed_q,
    rei_split_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lk_rob_age.vh"

  localparam IW = LK_LQ_IDX_W;
  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;

  input wire clk;
  input wire rst_n;

  input wire [P-1:0] s1_split_lower;
  input wire [T-1:0] kill_valid;
  input wire [T*LK_ROB_W-1:0] kill_rob;

  // REPLAY QUEUE RE-ISSUE
  input wire [P-1:0] rpl_rei_valid;
  input wire [P*LK_TID_W-1:0] rpl_rei_thread;
  input wire [P*LK_ROB_W-1:0] rpl_rei_rob;
  input wire [P*IW-1:0] rpl_rei_lq;
  input wire [P-1:0] rpl_rei_epoch;
  input wire [P*LK_VA_W-1:0] rpl_rei_va;
  input wire [P*LK_SIZE_W-1:0] rpl_rei_size;
  input wire [P-1:0] rpl_rei_signed;
  input wire [P-1:0] rpl_rei_split;
  output wire [P-1:0] agu_rei_ready;

  // LQ RE-ISSUE
  input wire lq_rei_valid;
  input wire [LK_TID_W-1:0] lq_rei_thread;
  input wire [IW-1:0] lq_rei_lq;
  input wire lq_rei_epoch;
  input wire [LK_ROB_W-1:0] lq_rei_rob;
  input wire [LK_VA_W-1:0] lq_rei_va;
  input wire [LK_SIZE_W-1:0] lq_rei_size;
  input wire lq_rei_signed;
  input wire lq_rei_split;
  output wire agu_lq_rei_ready;
  input wire [T-1:0] lq_rei_room;  // credit for one more load

  // NEXT SLOTS, FOR THE READIES
  output wire [T-1:0] lq_take;
  output wire [P-1:0] core_free;
  output wire [P-1:0] rei_next;
  output wire [P*LK_TID_W-1:0] rei_next_thread;

  // SLOT OWNERS AND RE-ISSUE REGISTERS
  output reg [P-1:0] own_upper_q;
  output reg [P-1:0] own_rei_q;
  output reg [P-1:0] rei_valid_q;
  output reg [P*LK_TID_W-1:0] rei_thread_q;
  output reg [P*LK_ROB_W-1:0] rei_rob_q;
  output reg [P*IW-1:0] rei_lq_q;
  output reg [P-1:0] rei_epoch_q;
  output reg [P*LK_VA_W-1:0] rei_va_q;
  output reg [P*LK_SIZE_W-1:0] rei_size_q;
  output reg [P-1:0] rei_signed_q;
  output reg [P-1:0] rei_split_q;

  integer pipe;

  // REPLAY QUEUE TAKES
  // The slot after a lower half belongs to its upper half, and every other
  // slot is offered to the replay queue first.
  wire [P-1:0] rpl_take = rpl_rei_valid & ~s1_split_lower;

  assign agu_rei_ready = ~s1_split_lower;

  // LQ TAKE
  wire [P-1:0] lq_slot_free = ~s1_split_lower & ~rpl_rei_valid;
  wire lq_pipe = !lq_slot_free[0];
  assign agu_lq_rei_ready = (|lq_slot_free) && lq_rei_room[lq_rei_thread];
  wire lq_accept = lq_rei_valid && agu_lq_rei_ready;

  reg [P-1:0] lq_to_pipe;
  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) lq_to_pipe[pipe] = lq_accept && (lq_pipe == pipe[0]);
  end

  assign lq_take   = {{(T - 1) {1'b0}}, lq_accept} << lq_rei_thread;
  assign rei_next  = rpl_take | lq_to_pipe;
  assign core_free = ~s1_split_lower & ~rei_next;

  // NEXT PAYLOAD
  reg [P-1:0] rei_valid_d;
  reg [P*LK_TID_W-1:0] rei_thread_d;
  reg [P*LK_ROB_W-1:0] rei_rob_d;
  reg [P*IW-1:0] rei_lq_d;
  reg [P-1:0] rei_epoch_d;
  reg [P*LK_VA_W-1:0] rei_va_d;
  reg [P*LK_SIZE_W-1:0] rei_size_d;
  reg [P-1:0] rei_signed_d;
  reg [P-1:0] rei_split_d;
  reg [LK_TID_W-1:0] next_thread;
  reg next_killed;

  always @(*) begin
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (rpl_take[pipe]) begin
        rei_thread_d[pipe*LK_TID_W+:LK_TID_W] = rpl_rei_thread[pipe*LK_TID_W+:LK_TID_W];
        rei_rob_d[pipe*LK_ROB_W+:LK_ROB_W] = rpl_rei_rob[pipe*LK_ROB_W+:LK_ROB_W];
        rei_lq_d[pipe*IW+:IW] = rpl_rei_lq[pipe*IW+:IW];
        rei_epoch_d[pipe] = rpl_rei_epoch[pipe];
        rei_va_d[pipe*LK_VA_W+:LK_VA_W] = rpl_rei_va[pipe*LK_VA_W+:LK_VA_W];
        rei_size_d[pipe*LK_SIZE_W+:LK_SIZE_W] = rpl_rei_size[pipe*LK_SIZE_W+:LK_SIZE_W];
        rei_signed_d[pipe] = rpl_rei_signed[pipe];
        rei_split_d[pipe] = rpl_rei_split[pipe];
      end else begin
        rei_thread_d[pipe*LK_TID_W+:LK_TID_W] = lq_rei_thread;
        rei_rob_d[pipe*LK_ROB_W+:LK_ROB_W] = lq_rei_rob;
        rei_lq_d[pipe*IW+:IW] = lq_rei_lq;
        rei_epoch_d[pipe] = lq_rei_epoch;
        rei_va_d[pipe*LK_VA_W+:LK_VA_W] = lq_rei_va;
        rei_size_d[pipe*LK_SIZE_W+:LK_SIZE_W] = lq_rei_size;
        rei_signed_d[pipe] = lq_rei_signed;
        rei_split_d[pipe] = lq_rei_split;
      end

      // A re-issue taken in a kill cycle of its range enters no stage.
      next_thread = rei_thread_d[pipe*LK_TID_W+:LK_TID_W];
      next_killed = kill_valid[next_thread] && lk_rob_at_or_after(
          rei_rob_d[pipe*LK_ROB_W+:LK_ROB_W], kill_rob[next_thread*LK_ROB_W+:LK_ROB_W]);
      rei_valid_d[pipe] = rei_next[pipe] && !next_killed;
    end
  end

  assign rei_next_thread = rei_thread_d;

  // OWNER REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_upper_q <= {P{1'b0}};
      own_rei_q   <= {P{1'b0}};
      rei_valid_q <= {P{1'b0}};
    end else begin
      own_upper_q <= s1_split_lower;
      own_rei_q   <= rei_next;
      rei_valid_q <= rei_valid_d;
    end
  end

  always @(posedge clk) begin
    rei_thread_q <= rei_thread_d;
    rei_rob_q <= rei_rob_d;
    rei_lq_q <= rei_lq_d;
    rei_epoch_q <= rei_epoch_d;
    rei_va_q <= rei_va_d;
    rei_size_q <= rei_size_d;
    rei_signed_q <= rei_signed_d;
    rei_split_q <= rei_split_d;
  end

endmodule

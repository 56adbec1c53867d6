// Load issue readies from replay credits, the MSHR quota and the next slot owners.
module lk_agu_ready #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    rpl_credit,
    dc_mshr_count,
    thr_active,
    count_early,
    count_quota,
    ins_valid,
    ins_thread,

    lq_take,
    core_free,
    rei_next,
    rei_next_thread,

    lq_rei_room,
    ld_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = LK_LD_PIPES;
  localparam T = LK_THREADS;
  localparam CW = LK_RPL_IDX_W + 1;
  localparam SW = 7;  // signed room arithmetic

  input wire clk;
  input wire rst_n;

  input wire [T*CW-1:0] rpl_credit;
  input wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input wire [T-1:0] thr_active;
  input wire [P*T*2-1:0] count_early;
  input wire [P*T*3-1:0] count_quota;
  input wire [P-1:0] ins_valid;
  input wire [P*LK_TID_W-1:0] ins_thread;

  input wire [T-1:0] lq_take;
  input wire [P-1:0] core_free;
  input wire [P-1:0] rei_next;
  input wire [P*LK_TID_W-1:0] rei_next_thread;

  output reg [T-1:0] lq_rei_room;
  output reg [P*T-1:0] ld_ready;

  integer pipe;
  integer thread;

  // FIRST CYCLE AFTER RESET
  // The replay credits still show their reset value of zero in this cycle,
  // while every stage and replay entry is empty, so two loads per thread are
  // allowed for the next cycle.
  reg first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_q <= 1'b1;
    else first_q <= 1'b0;
  end

  // ROOM PER THREAD
  // A load in stage 4 claims a replay entry only when it inserts in this
  // cycle. Counting every stage 4 load would keep a thread at its cap of 8
  // from taking two loads in every cycle.
  reg signed [SW-1:0] in_pipes;
  reg signed [SW-1:0] early;
  reg signed [SW-1:0] candidates;
  reg signed [SW-1:0] entering;
  reg signed [SW-1:0] budget;
  reg signed [SW-1:0] quota_room;
  reg signed [SW-1:0] room;
  reg [T-1:0] room_one;
  reg [T-1:0] room_two;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      in_pipes = {SW{1'b0}};
      early = {SW{1'b0}};
      candidates = {SW{1'b0}};
      entering = {SW{1'b0}};
      quota_room = {SW{1'b0}};
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        early = early + $signed({{(SW - 2) {1'b0}}, count_early[(pipe*T+thread)*2+:2]});
        candidates = candidates + $signed({{(SW - 3) {1'b0}}, count_quota[(pipe*T+thread)*3+:3]});
        if (ins_valid[pipe] && ins_thread[pipe*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0])
          in_pipes = in_pipes + 1;
        if (rei_next[pipe] && rei_next_thread[pipe*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0])
          entering = entering + 1;
      end

      in_pipes = in_pipes + early;
      if (first_q) budget = 2;
      else budget = $signed({{(SW - CW) {1'b0}}, rpl_credit[thread*CW+:CW]}) - in_pipes;
      lq_rei_room[thread] = budget > 0;

      room = budget - $signed({{(SW - 1) {1'b0}}, lq_take[thread]});
      if (thr_active[T-1-thread]) begin
        quota_room = LK_MSHR_QUOTA_SHARED - $signed(
            {{(SW - LK_MSHR_IDX_W) {1'b0}}, dc_mshr_count[thread*LK_MSHR_IDX_W+:LK_MSHR_IDX_W]}) -
            candidates - entering;
        if (quota_room < room) room = quota_room;
      end
      room_one[thread] = room > 0;
      room_two[thread] = room > 1;
    end
  end

  // READY REGISTERS
  // With room for one load only the lowest free pipe offers it.
  reg [P*T-1:0] ready_d;
  reg lower_free;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      lower_free = 1'b0;
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        ready_d[pipe*T+thread] = core_free[pipe] && (room_two[thread] || (room_one[thread] && !lower_free));
        if (core_free[pipe]) lower_free = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ld_ready <= {P * T{1'b0}};
    else ld_ready <= ready_d;
  end

endmodule

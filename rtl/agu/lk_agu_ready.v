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
    s1_early,
    s1_quota,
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
  localparam LATE_W = 3;  // amounts of this cycle's issue, 0 to 7
  localparam LATE_N = 8;

  input wire clk;
  input wire rst_n;

  input wire [T*CW-1:0] rpl_credit;
  input wire [T*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input wire [T-1:0] thr_active;
  input wire [P*T-1:0] s1_early;
  input wire [P*T*2-1:0] s1_quota;
  input wire [P*T*2-1:0] count_early;
  input wire [P*T*2-1:0] count_quota;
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
  // Two loads per thread are allowed in this cycle, because the replay credits
  // still read zero while every stage and replay entry is empty.
  reg first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_q <= 1'b1;
    else first_q <= 1'b0;
  end

  // ROOM PER THREAD
  // Only a stage 4 load that inserts in this cycle claims a replay entry.
  // Counting every stage 4 load would keep a thread at its cap of 8 from
  // taking two loads per cycle.
  //
  // Budget and quota are compared from registers with every amount that this
  // cycle's stage 1 loads, LQ take and re-issues can add. Those amounts come
  // late from the handshakes, so they only select a compare.
  reg signed [SW-1:0] held;
  reg signed [SW-1:0] candidates;
  reg signed [SW-1:0] budget;
  reg signed [SW-1:0] quota_room;
  reg [LATE_N-1:0] budget_over;  // bit k set when budget above k
  reg [LATE_N-1:0] quota_over;  // bit k set when quota room above k
  reg [LATE_W-1:0] early_late;
  reg [LATE_W-1:0] room_late;
  reg [LATE_W-1:0] quota_late;
  reg [T-1:0] room_one;
  reg [T-1:0] room_two;
  integer amount;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      held = {SW{1'b0}};
      candidates = {SW{1'b0}};
      early_late = {LATE_W{1'b0}};
      quota_late = {LATE_W{1'b0}};
      for (pipe = 0; pipe < P; pipe = pipe + 1) begin
        held = held + $signed({{(SW - 2) {1'b0}}, count_early[(pipe*T+thread)*2+:2]});
        candidates = candidates + $signed({{(SW - 2) {1'b0}}, count_quota[(pipe*T+thread)*2+:2]});
        if (ins_valid[pipe] && ins_thread[pipe*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0])
          held = held + 1;
        early_late = early_late + {{(LATE_W - 1) {1'b0}}, s1_early[pipe*T+thread]};
        quota_late = quota_late + {{(LATE_W - 2) {1'b0}}, s1_quota[(pipe*T+thread)*2+:2]};
        if (rei_next[pipe] && rei_next_thread[pipe*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0])
          quota_late = quota_late + 1'b1;
      end

      // first cycle after reset
      if (first_q) begin
        budget = 2;
        early_late = {LATE_W{1'b0}};
      end else begin
        budget = $signed({{(SW - CW) {1'b0}}, rpl_credit[thread*CW+:CW]}) - held;
      end
      quota_room = LK_MSHR_QUOTA_SHARED - $signed(
          {{(SW - LK_MSHR_IDX_W) {1'b0}}, dc_mshr_count[thread*LK_MSHR_IDX_W+:LK_MSHR_IDX_W]}) -
          candidates;
      for (amount = 0; amount < LATE_N; amount = amount + 1) begin
        budget_over[amount] = budget > $signed(amount[SW-1:0]);
        quota_over[amount]  = quota_room > $signed(amount[SW-1:0]);
      end

      room_late = early_late + {{(LATE_W - 1) {1'b0}}, lq_take[thread]};
      lq_rei_room[thread] = budget_over[early_late];
      room_one[thread] = budget_over[room_late] &&
          (!thr_active[T-1-thread] || quota_over[quota_late]);
      room_two[thread] = budget_over[room_late+1'b1] &&
          (!thr_active[T-1-thread] || quota_over[quota_late+1'b1]);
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

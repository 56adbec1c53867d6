// Per-thread replay credits from the held entries, this cycle's claims and thread activity.
module lk_rpl_credit (
    clk,
    rst_n,

    thr_active,
    rei_take,
    rei_thread,
    rei_split,
    entry_valid,
    entry_thread,
    ins_claim,
    ins_thread,

    rpl_credit,
    over_cap
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = LK_RPL_ENTRIES;
  localparam T = LK_THREADS;
  localparam CW = LK_RPL_IDX_W + 1;
  localparam SW = CW + 2;  // signed working width
  localparam WIDE_HISTORY = 6;  // cycles a load issued against a cap of 16 can still insert
  localparam TAKE_HISTORY = 3;  // earlier cycles whose re-issues are still in stages 1 to 4
  localparam SPLIT_HISTORY = TAKE_HISTORY + 1;  // split upper half one cycle behind
  localparam P = LK_LD_PIPES;
  localparam XW = 4;
  localparam OW = CW + 1;  // entries and re-issues in flight
  // What a sibling that still issues against a cap of 16 can add to its next
  // occupancy by the cycle after: two stage 4 inserts and eight loads in
  // stages 1 to 4.
  localparam PIPE_CLAIMS = 5 * P;

  input wire clk;
  input wire rst_n;

  input wire [T-1:0] thr_active;
  input wire [P-1:0] rei_take;
  input wire [P*LK_TID_W-1:0] rei_thread;
  input wire [P-1:0] rei_split;
  input wire [N-1:0] entry_valid;
  input wire [N*LK_TID_W-1:0] entry_thread;
  input wire [P-1:0] ins_claim;
  input wire [P*LK_TID_W-1:0] ins_thread;

  output reg [T*CW-1:0] rpl_credit;
  output reg [T-1:0] over_cap;  // above the shared cap while the sibling is active

  integer entry;
  integer thread;
  integer pipe;
  integer age;

  // RE-ISSUES IN FLIGHT
  // A re-issue needs no credit, so a thread above its cap can take its
  // entries back out of the pipes, and its re-issues count as its claims.
  // This cycle's re-issues leave the queue as they enter the pipes, so they
  // cancel out of every sum but the own occupancy and the wide bound. There
  // they are added last, because the pipe's ready comes late.
  // A split re-issue inserts from its upper half one cycle after the take, so
  // split takes are counted for one cycle more.
  reg [T*2-1:0] take_count;
  reg [T*2-1:0] split_count;
  reg [T*TAKE_HISTORY*2-1:0] take_history_q;
  reg [T*SPLIT_HISTORY*2-1:0] split_history_q;
  reg [T*XW-1:0] earlier_takes;

  always @(*) begin
    take_count  = {T * 2{1'b0}};
    split_count = {T * 2{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (rei_take[pipe]) begin
        if (rei_thread[pipe*LK_TID_W]) take_count[2+:2] = take_count[2+:2] + 1'b1;
        else take_count[0+:2] = take_count[0+:2] + 1'b1;
      end
      if (rei_take[pipe] && rei_split[pipe]) begin
        if (rei_thread[pipe*LK_TID_W]) split_count[2+:2] = split_count[2+:2] + 1'b1;
        else split_count[0+:2] = split_count[0+:2] + 1'b1;
      end
    end
    for (thread = 0; thread < T; thread = thread + 1) begin
      earlier_takes[thread*XW+:XW] = {
        {(XW - 2) {1'b0}}, split_history_q[(thread*SPLIT_HISTORY+SPLIT_HISTORY-1)*2+:2]
      };
      for (age = 0; age < TAKE_HISTORY; age = age + 1) begin
        earlier_takes[thread*XW+:XW] = earlier_takes[thread*XW+:XW] +
            {{(XW - 2) {1'b0}}, take_history_q[(thread*TAKE_HISTORY+age)*2+:2]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q  <= {T * TAKE_HISTORY * 2{1'b0}};
      split_history_q <= {T * SPLIT_HISTORY * 2{1'b0}};
    end else begin
      for (thread = 0; thread < T; thread = thread + 1) begin
        take_history_q[thread*TAKE_HISTORY*2+:TAKE_HISTORY*2] <= {
          take_history_q[thread*TAKE_HISTORY*2+:(TAKE_HISTORY-1)*2], take_count[thread*2+:2]
        };
        split_history_q[thread*SPLIT_HISTORY*2+:SPLIT_HISTORY*2] <= {
          split_history_q[thread*SPLIT_HISTORY*2+:(SPLIT_HISTORY-1)*2], split_count[thread*2+:2]
        };
      end
    end
  end

  // HELD ENTRIES AND CLAIMS
  // The end-of-cycle occupancy is the entries held now, less the re-issues
  // taken, plus the claims. Leaving out this cycle's kill and epoch drops only
  // lowers the credits for one cycle. The held count is an adder tree, because
  // it starts the longest path into the credits.
  reg [T*CW-1:0] held;
  reg [T*2-1:0] claim_count;
  reg [CW-1:0] tree[0:2*N-2];
  integer node;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        tree[N-1+entry] = {
          {(CW - 1) {1'b0}},
          entry_valid[entry] && (entry_thread[entry*LK_TID_W+:LK_TID_W] == thread[LK_TID_W-1:0])
        };
      end
      for (node = N - 2; node >= 0; node = node - 1) begin
        tree[node] = tree[2*node+1] + tree[2*node+2];
      end
      held[thread*CW+:CW] = tree[0];
    end
    claim_count = {T * 2{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (ins_claim[pipe]) begin
        if (ins_thread[pipe*LK_TID_W]) claim_count[2+:2] = claim_count[2+:2] + 1'b1;
        else claim_count[0+:2] = claim_count[0+:2] + 1'b1;
      end
    end
  end

  // occupancy before this cycle's re-issues
  reg signed [SW-1:0] before_take[0:T-1];

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      before_take[thread] = $signed({2'b00, held[thread*CW+:CW]}) +
          $signed({{(SW - 2) {1'b0}}, claim_count[thread*2+:2]});
    end
  end

  // WIDE CAP HISTORY
  // A thread had the full cap when its sibling was inactive in this cycle or
  // one of the last WIDE_HISTORY cycles. Reset counts as wide.
  reg [T*WIDE_HISTORY-1:0] wide_q;
  reg [T-1:0] wide;
  reg [T-1:0] sibling_active;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      sibling_active[thread] = thr_active[T-1-thread];
      wide[thread] = !sibling_active[thread] || (|wide_q[thread*WIDE_HISTORY+:WIDE_HISTORY]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wide_q <= {T * WIDE_HISTORY{1'b1}};
    else begin
      for (thread = 0; thread < T; thread = thread + 1) begin
        wide_q[thread*WIDE_HISTORY+:WIDE_HISTORY] <= {
          wide_q[thread*WIDE_HISTORY+:WIDE_HISTORY-1], !sibling_active[thread]
        };
      end
    end
  end

  // OVER THE CAP
  // Re-issues in flight count as held, so that a wait taken out of the queue
  // still parks when it comes back.
  reg [OW-1:0] own_claim;
  reg [ T-1:0] over_cap_d;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_claim = before_take[thread][OW-1:0] + {{(OW - XW) {1'b0}}, earlier_takes[thread*XW+:XW]};
      over_cap_d[thread] = sibling_active[thread] && (own_claim > LK_RPL_SHARED_MAX[OW-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) over_cap <= {T{1'b0}};
    else over_cap <= over_cap_d;
  end

  // CREDIT
  // The sibling's bound covers every entry it can still come to hold. That is
  // 8 within its cap, or its entries plus its re-issues in flight above it.
  // While loads it issued against a cap of 16 may still be in flight, its
  // entries plus what the pipes can still add bound it instead. A bound of at
  // least 8 also caps this thread at 8 while the sibling is active.
  // An inactive sibling can allocate in this cycle and have at most one load
  // on each pipe accepted in the next under its credit register, so its bound
  // is that credit capped at the pipe count.
  localparam LATE_MAX = 2 * P;  // re-issues of both threads in one cycle
  localparam IDLE_CLAIMS = P;  // loads of an inactive sibling in the next cycle

  reg signed [SW-1:0] sib_claim;
  reg [CW-1:0] idle_bound;
  reg signed [SW-1:0] sib_bound;
  reg signed [SW-1:0] room_base;
  reg signed [SW-1:0] room;
  reg [2:0] late_takes;
  reg [(LATE_MAX+1)*CW-1:0] credit_by_takes;
  reg [T*CW-1:0] credit_d;
  integer takes;

  always @(*) begin
    credit_d = {T * CW{1'b0}};
    for (thread = 0; thread < T; thread = thread + 1) begin
      sib_claim = before_take[T-1-thread] +
          $signed({{(SW - XW) {1'b0}}, earlier_takes[(T-1-thread)*XW+:XW]});
      idle_bound = rpl_credit[(T-1-thread)*CW+:CW];
      if (idle_bound > IDLE_CLAIMS[CW-1:0]) idle_bound = IDLE_CLAIMS[CW-1:0];
      if (!thr_active[T-1-thread]) sib_bound = $signed({{(SW - CW) {1'b0}}, idle_bound});
      else if (wide[T-1-thread]) sib_bound = before_take[T-1-thread] + PIPE_CLAIMS;
      else if (sib_claim > LK_RPL_SHARED_MAX) sib_bound = sib_claim;
      else sib_bound = LK_RPL_SHARED_MAX;
      room_base = LK_RPL_ENTRIES - before_take[thread] - sib_bound;

      // A credit is formed for every count of late re-issues, and the late count picks one.
      for (takes = 0; takes <= LATE_MAX; takes = takes + 1) begin
        room = room_base + $signed({{(SW - 3) {1'b0}}, takes[2:0]});
        credit_by_takes[takes*CW+:CW] = (room < 0) ? {CW{1'b0}} : room[CW-1:0];
      end
      late_takes = {1'b0, take_count[thread*2+:2]};
      if (thr_active[T-1-thread] && wide[T-1-thread])
        late_takes = late_takes + {1'b0, take_count[(T-1-thread)*2+:2]};
      for (takes = 0; takes <= LATE_MAX; takes = takes + 1) begin
        if (late_takes == takes[2:0]) credit_d[thread*CW+:CW] = credit_by_takes[takes*CW+:CW];
      end
      if (over_cap_d[thread]) credit_d[thread*CW+:CW] = {CW{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rpl_credit <= {T * CW{1'b0}};
    else rpl_credit <= credit_d;
  end

endmodule

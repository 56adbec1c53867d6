// Per-thread replay credits from the next-state occupancy and thread activity.
module lk_rpl_credit (
    clk,
    rst_n,

    thr_active,
    rei_take,
    rei_thread,
    next_valid,
    next_thread,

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
  input wire [N-1:0] next_valid;
  input wire [N*LK_TID_W-1:0] next_thread;

  output reg [T*CW-1:0] rpl_credit;
  output reg [T-1:0] over_cap;  // above the shared cap while the sibling is active

  integer entry;
  integer thread;
  integer pipe;
  integer age;

  // RE-ISSUES IN FLIGHT
  // A re-issue needs no credit, so a thread above its cap can take its
  // entries back out of the pipes. Count them as claims of the thread.
  reg [T*2-1:0] take_count;
  reg [T*TAKE_HISTORY*2-1:0] take_history_q;
  reg [T*XW-1:0] reissued;

  always @(*) begin
    take_count = {T * 2{1'b0}};
    for (pipe = 0; pipe < P; pipe = pipe + 1) begin
      if (rei_take[pipe]) begin
        if (rei_thread[pipe*LK_TID_W]) take_count[2+:2] = take_count[2+:2] + 1'b1;
        else take_count[0+:2] = take_count[0+:2] + 1'b1;
      end
    end
    for (thread = 0; thread < T; thread = thread + 1) begin
      reissued[thread*XW+:XW] = {{(XW - 2) {1'b0}}, take_count[thread*2+:2]};
      for (age = 0; age < TAKE_HISTORY; age = age + 1) begin
        reissued[thread*XW+:XW] = reissued[thread*XW+:XW] +
            {{(XW - 2) {1'b0}}, take_history_q[(thread*TAKE_HISTORY+age)*2+:2]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_history_q <= {T * TAKE_HISTORY * 2{1'b0}};
    else begin
      for (thread = 0; thread < T; thread = thread + 1) begin
        take_history_q[thread*TAKE_HISTORY*2+:TAKE_HISTORY*2] <= {
          take_history_q[thread*TAKE_HISTORY*2+:(TAKE_HISTORY-1)*2], take_count[thread*2+:2]
        };
      end
    end
  end

  // NEXT OCCUPANCY
  reg [T*CW-1:0] occupancy;

  always @(*) begin
    occupancy = {T * CW{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (next_valid[entry]) begin
        if (next_thread[entry*LK_TID_W]) occupancy[CW+:CW] = occupancy[CW+:CW] + 1'b1;
        else occupancy[0+:CW] = occupancy[0+:CW] + 1'b1;
      end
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

  // CREDIT
  // The sibling's bound covers every entry it can still come to hold. Within
  // its cap that is 8, or its entries plus its re-issues in flight when it is
  // above the cap. While loads that it issued against a cap of 16 may still be
  // in flight, its entries plus what the pipes can still add bound it instead,
  // which is never less. Because the bound is at least 8, it also caps the
  // thread at 8 while the sibling is active.
  reg signed [SW-1:0] own_occ;
  reg signed [SW-1:0] sib_occ;
  reg signed [SW-1:0] sib_claim;
  reg signed [SW-1:0] sib_bound;
  reg signed [SW-1:0] room;
  reg [T*CW-1:0] credit_d;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_occ   = $signed({2'b00, occupancy[thread*CW+:CW]});
      sib_occ   = $signed({2'b00, occupancy[(T-1-thread)*CW+:CW]});
      sib_claim = sib_occ + $signed({{(SW - XW) {1'b0}}, reissued[(T-1-thread)*XW+:XW]});
      sib_bound = 0;
      if (thr_active[T-1-thread]) begin
        if (wide[T-1-thread]) sib_bound = sib_occ + PIPE_CLAIMS;
        else if (sib_claim > LK_RPL_SHARED_MAX) sib_bound = sib_claim;
        else sib_bound = LK_RPL_SHARED_MAX;
      end
      room = LK_RPL_ENTRIES - own_occ - sib_bound;
      credit_d[thread*CW+:CW] = (room < 0) ? {CW{1'b0}} : room[CW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rpl_credit <= {T * CW{1'b0}};
    else rpl_credit <= credit_d;
  end

  // OVER THE CAP
  // Re-issues in flight count as held, so that a wait taken out of the queue
  // still parks when it comes back.
  reg [T*OW-1:0] own_claim;

  always @(*) begin
    for (thread = 0; thread < T; thread = thread + 1) begin
      own_claim[thread*OW+:OW] = {{(OW - CW) {1'b0}}, occupancy[thread*CW+:CW]} +
          {{(OW - XW) {1'b0}}, reissued[thread*XW+:XW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) over_cap <= {T{1'b0}};
    else begin
      for (thread = 0; thread < T; thread = thread + 1) begin
        over_cap[thread] <= sibling_active[thread] &&
            (own_claim[thread*OW+:OW] > LK_RPL_SHARED_MAX[OW-1:0]);
      end
    end
  end

endmodule

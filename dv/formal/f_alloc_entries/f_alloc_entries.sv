module f_alloc_entries #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [7:0] dc_mshr_count,
    input logic [LQ_ENTRIES-1:0] lq_free,
    input logic [SQ_ENTRIES-1:0] sq_free
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam LN = LQ_ENTRIES;
  localparam SN = SQ_ENTRIES;
  localparam LIW = LK_LQ_IDX_W;
  localparam SIW = LK_SQ_IDX_W;
  localparam LCW = LK_LQ_CNT_W;
  localparam SCW = LK_SQ_CNT_W;

  // RESET
  // Reset is held in the first cycle and may come again at any time.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && !reset_request;

  wire [1:0] alloc_ready;
  wire [4*LIW-1:0] alloc_lq;
  wire [4*SIW-1:0] alloc_sq;
  wire [3*LN-1:0] alloc_lq_pick;
  wire [2:0] alloc_lq_take;
  wire [3:0] alloc_lq_we;
  wire [3:0] alloc_sq_we;
  wire [2*LCW-1:0] alloc_lq_count;
  wire [2*SCW-1:0] alloc_sq_count;

  lk_alloc #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_thread  (alloc_thread),
      .alloc_kind    (alloc_kind),
      .alloc_ready   (alloc_ready),
      .alloc_lq      (alloc_lq),
      .alloc_sq      (alloc_sq),
      .alloc_lq_pick (alloc_lq_pick),
      .alloc_lq_take (alloc_lq_take),
      .alloc_lq_we   (alloc_lq_we),
      .alloc_sq_we   (alloc_sq_we),
      .dc_mshr_count (dc_mshr_count),
      .lq_free       (lq_free),
      .sq_free       (sq_free),
      .alloc_lq_count(alloc_lq_count),
      .alloc_sq_count(alloc_sq_count)
  );

  // ENTRIES HELD, FROM THE PORTS
  // An entry is held from the cycle after a lane writes it until the cycle after the queue
  // frees it.
  logic [LN-1:0] lq_held_q;
  logic [SN-1:0] sq_held_q;
  logic [LN-1:0] lq_thread_q;  // thread 1 holds the entry
  logic [SN-1:0] sq_thread_q;
  logic [LN-1:0] lq_new;
  logic [SN-1:0] sq_new;
  logic [LN-1:0] lq_new_one;
  logic [SN-1:0] sq_new_one;
  logic [LCW-1:0] lq_held[2];
  logic [SCW-1:0] sq_held[2];
  logic [2:0] lq_taken[2];
  logic [1:0] sq_taken[2];
  logic lq_twice;
  logic sq_twice;
  logic sq_in_range;

  always_comb begin
    lq_new = '0;
    sq_new = '0;
    lq_new_one = '0;
    sq_new_one = '0;
    lq_twice = 1'b0;
    sq_twice = 1'b0;
    sq_in_range = 1'b1;
    lq_taken = '{3'd0, 3'd0};
    sq_taken = '{2'd0, 2'd0};
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_lq_we[lane]) begin
        if (lq_held_q[alloc_lq[lane*LIW+:LIW]] || lq_new[alloc_lq[lane*LIW+:LIW]]) lq_twice = 1'b1;
        lq_new[alloc_lq[lane*LIW+:LIW]] = 1'b1;
        if (alloc_thread[lane]) lq_new_one[alloc_lq[lane*LIW+:LIW]] = 1'b1;
        lq_taken[alloc_thread[lane]] = lq_taken[alloc_thread[lane]] + 3'd1;
      end
      if (alloc_sq_we[lane]) begin
        if (alloc_sq[lane*SIW+:SIW] >= SN) sq_in_range = 1'b0;
        else if (sq_held_q[alloc_sq[lane*SIW+:SIW]] || sq_new[alloc_sq[lane*SIW+:SIW]])
          sq_twice = 1'b1;
        if (alloc_sq[lane*SIW+:SIW] < SN) sq_new[alloc_sq[lane*SIW+:SIW]] = 1'b1;
        if (alloc_thread[lane] && alloc_sq[lane*SIW+:SIW] < SN)
          sq_new_one[alloc_sq[lane*SIW+:SIW]] = 1'b1;
        sq_taken[alloc_thread[lane]] = sq_taken[alloc_thread[lane]] + 2'd1;
      end
    end

    lq_held = '{'0, '0};
    sq_held = '{'0, '0};
    for (int entry = 0; entry < LN; entry++)
    if (lq_held_q[entry]) lq_held[lq_thread_q[entry]] = lq_held[lq_thread_q[entry]] + 1'b1;
    for (int entry = 0; entry < SN; entry++)
    if (sq_held_q[entry]) sq_held[sq_thread_q[entry]] = sq_held[sq_thread_q[entry]] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_held_q   <= '0;
      sq_held_q   <= '0;
      lq_thread_q <= '0;
      sq_thread_q <= '0;
    end else begin
      lq_held_q   <= (lq_held_q & ~lq_free) | lq_new;
      sq_held_q   <= (sq_held_q & ~sq_free) | sq_new;
      lq_thread_q <= (lq_thread_q & ~lq_new) | lq_new_one;
      sq_thread_q <= (sq_thread_q & ~sq_new) | sq_new_one;
    end
  end

  // MSHR COUNTS OF THE LAST CYCLE
  // They set the readies, so a group is held to the cap that they select.
  logic [1:0] miss_q;
  always_ff @(posedge clk) begin
    miss_q[0] <= dc_mshr_count[3:0] > LK_MISS_CAP_MSHRS;
    miss_q[1] <= dc_mshr_count[7:4] > LK_MISS_CAP_MSHRS;
  end

  // QUEUE RULES
  // A queue frees only entries that it holds. The lanes are left free, also past the lane
  // limits, because the unit drops the lanes beyond them.
  always_comb begin
    if (rst_n) begin
      assume ((lq_free & ~lq_held_q) == '0);
      assume ((sq_free & ~sq_held_q) == '0);
    end
  end

  // SHARED ENTRIES IN USE
  function automatic int over(input int count, input int reserved);
    over = count > reserved ? count - reserved : 0;
  endfunction

  // FREE VECTORS, OWNERS AND COUNTS AGREE
  always_comb begin
    if (started && rst_n) begin
      assert (u_alloc.lq_free_q == ~lq_held_q);
      assert (u_alloc.sq_free_q == ~sq_held_q);
      assert ((u_alloc.lq_owner_q & lq_held_q) == (lq_thread_q & lq_held_q));
      assert ((u_alloc.sq_owner_q & sq_held_q) == (sq_thread_q & sq_held_q));
      for (int thread = 0; thread < 2; thread++) begin
        assert (alloc_lq_count[thread*LCW+:LCW] == lq_held[thread]);
        assert (alloc_sq_count[thread*SCW+:SCW] == sq_held[thread]);
      end
    end
  end

  // NO ENTRY HANDED OUT TWICE
  always_comb begin
    if (started && rst_n) begin
      assert (!lq_twice);
      assert (!sq_twice);
      assert (sq_in_range);
    end
  end

  // RESERVATIONS AND CAPS
  always_comb begin
    if (started && rst_n) begin
      assert (over(lq_held[0], LK_LQ_RSV) + over(lq_held[1], LK_LQ_RSV) <= LK_LQ_SHARED);
      assert (over(sq_held[0], LK_SQ_RSV) + over(sq_held[1], LK_SQ_RSV) <= LK_SQ_SHARED);
      for (int thread = 0; thread < 2; thread++) begin
        assert (lq_held[thread] <= LK_LQ_CAP);
        assert (sq_held[thread] <= LK_SQ_CAP);
        if (lq_taken[thread] != 0)
          assert (lq_held[thread] + lq_taken[thread] <= (miss_q[thread] ? LK_LQ_MISS_CAP : LK_LQ_CAP));
        if (sq_taken[thread] != 0)
          assert (sq_held[thread] + sq_taken[thread] <= (miss_q[thread] ? LK_SQ_MISS_CAP : LK_SQ_CAP));
      end
    end
  end

  // INDUCTION INVARIANTS
  // The registered picks are a fresh search of the free vector, and a high ready means a full
  // group fits under the counts and the MSHR counts that set it.
  logic [LN-1:0] lq_first_ref;
  logic [LN-1:0] lq_second_ref;
  logic [LN-1:0] lq_last_ref;
  logic [SN-1:0] sq_first_ref;
  logic [LIW-1:0] lq_first_at;
  logic [LIW-1:0] lq_second_at;
  logic [LIW-1:0] lq_last_at;
  logic [SIW-1:0] sq_first_at;

  always_comb begin
    lq_first_ref = '0;
    lq_second_ref = '0;
    lq_last_ref = '0;
    sq_first_ref = '0;
    lq_first_at = '0;
    lq_second_at = '0;
    lq_last_at = '0;
    sq_first_at = '0;
    for (int entry = LN - 1; entry >= 0; entry--)
    if (!lq_held_q[entry]) begin
      lq_second_ref = lq_first_ref;
      lq_second_at = lq_first_at;
      lq_first_ref = '0;
      lq_first_ref[entry] = 1'b1;
      lq_first_at = entry[LIW-1:0];
    end
    for (int entry = 0; entry < LN; entry++)
    if (!lq_held_q[entry]) begin
      lq_last_ref = '0;
      lq_last_ref[entry] = 1'b1;
      lq_last_at = entry[LIW-1:0];
    end
    for (int entry = SN - 1; entry >= 0; entry--)
    if (!sq_held_q[entry]) begin
      sq_first_ref = '0;
      sq_first_ref[entry] = 1'b1;
      sq_first_at = entry[SIW-1:0];
    end
  end

  function automatic logic fits(input int held, input int other, input int reserved,
                                input int shared, input int cap, input int group);
    int spare;
    int free_shared;
    spare = held < reserved ? reserved - held : 0;
    free_shared = shared - over(held, reserved) - over(other, reserved);
    fits = held + group <= cap && group <= spare + free_shared;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert (u_alloc.lq_first_hot_q == lq_first_ref);
      assert (u_alloc.lq_second_hot_q == lq_second_ref);
      assert (u_alloc.lq_last_hot_q == lq_last_ref);
      assert (u_alloc.sq_first_hot_q == sq_first_ref);
      if (lq_first_ref != '0) assert (u_alloc.lq_first_index_q == lq_first_at);
      if (lq_second_ref != '0) assert (u_alloc.lq_second_index_q == lq_second_at);
      if (lq_last_ref != '0) assert (u_alloc.lq_last_index_q == lq_last_at);
      if (sq_first_ref != '0) assert (u_alloc.sq_first_index_q == sq_first_at);
      for (int thread = 0; thread < 2; thread++)
      if (alloc_ready[thread]) begin
        assert (fits(lq_held[thread], lq_held[1-thread], LK_LQ_RSV, LK_LQ_SHARED,
                     miss_q[thread] ? LK_LQ_MISS_CAP : LK_LQ_CAP, LK_ALLOC_LOADS_MAX));
        assert (fits(sq_held[thread], sq_held[1-thread], LK_SQ_RSV, LK_SQ_SHARED,
                     miss_q[thread] ? LK_SQ_MISS_CAP : LK_SQ_CAP, LK_ALLOC_STORES_MAX));
      end
    end
  end

endmodule

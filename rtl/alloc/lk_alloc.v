// Allocation of LQ and SQ entries with per-thread reservations and caps.
module lk_alloc #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    alloc_valid,
    alloc_thread,
    alloc_kind,
    alloc_ready,
    alloc_lq,
    alloc_sq,
    alloc_lq_pick,
    alloc_lq_take,
    alloc_lq_we,
    alloc_sq_we,

    dc_mshr_count,
    lq_free,
    sq_free,

    alloc_lq_count,
    alloc_sq_count
);

  // shared includes, most constants unused
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [LK_ALLOC_LANES-1:0] alloc_valid;
  input wire [LK_ALLOC_LANES*LK_TID_W-1:0] alloc_thread;
  input wire [LK_ALLOC_LANES*LK_KIND_W-1:0] alloc_kind;
  output wire [LK_THREADS-1:0] alloc_ready;
  output reg [LK_ALLOC_LANES*LK_LQ_IDX_W-1:0] alloc_lq;
  output reg [LK_ALLOC_LANES*LK_SQ_IDX_W-1:0] alloc_sq;
  output wire [LK_ALLOC_LOADS_MAX*LQ_ENTRIES-1:0] alloc_lq_pick;  // first, second, last
  output wire [LK_ALLOC_LOADS_MAX-1:0] alloc_lq_take;
  output reg [LK_ALLOC_LANES-1:0] alloc_lq_we;
  output reg [LK_ALLOC_LANES-1:0] alloc_sq_we;

  input wire [LK_THREADS*LK_MSHR_IDX_W-1:0] dc_mshr_count;
  input wire [LQ_ENTRIES-1:0] lq_free;
  input wire [SQ_ENTRIES-1:0] sq_free;

  output wire [LK_THREADS*LK_LQ_CNT_W-1:0] alloc_lq_count;
  output wire [LK_THREADS*LK_SQ_CNT_W-1:0] alloc_sq_count;

  // STATE
  reg     [        LQ_ENTRIES-1:0] lq_free_q;
  reg     [        SQ_ENTRIES-1:0] sq_free_q;
  reg     [        LQ_ENTRIES-1:0] lq_owner_q;  // thread 1 holds the entry
  reg     [        SQ_ENTRIES-1:0] sq_owner_q;
  reg     [       LK_LQ_CNT_W-1:0] lq_count_q                                  [    0:LK_THREADS-1];
  reg     [       LK_SQ_CNT_W-1:0] sq_count_q                                  [    0:LK_THREADS-1];
  reg     [        LK_THREADS-1:0] ready_q;

  // PICKS OF THE CYCLE
  // The picks are made from the next free vector at the end of the previous cycle, so that a
  // request only steers a lane mux of flops.
  reg     [        LQ_ENTRIES-1:0] lq_first_hot_q;
  reg     [        LQ_ENTRIES-1:0] lq_second_hot_q;
  reg     [        LQ_ENTRIES-1:0] lq_last_hot_q;
  reg     [       LK_LQ_IDX_W-1:0] lq_first_index_q;
  reg     [       LK_LQ_IDX_W-1:0] lq_second_index_q;
  reg     [       LK_LQ_IDX_W-1:0] lq_last_index_q;
  reg     [        SQ_ENTRIES-1:0] sq_first_hot_q;
  reg     [       LK_SQ_IDX_W-1:0] sq_first_index_q;

  // LANE DECODE
  // Each lane's pick is a one-hot rank among the valid load lanes before it, so that the takes
  // are a flat AND-OR of the lanes rather than a chain of indexed writes.
  reg     [    LK_ALLOC_LANES-1:0] lane_ok;
  reg     [    LK_ALLOC_LANES-1:0] lane_load;
  reg     [    LK_ALLOC_LANES-1:0] lane_store;
  reg     [    LK_ALLOC_LANES-1:0] load_kind;  // valid load lane, ready or not
  reg     [    LK_ALLOC_LANES-1:0] store_kind;
  reg     [    LK_ALLOC_LANES-1:0] load_rank                                   [  0:LK_ALLOC_LANES];
  reg     [    LK_ALLOC_LANES-1:0] store_first;
  reg     [LK_ALLOC_LOADS_MAX-1:0] lane_pick                                   [0:LK_ALLOC_LANES-1];
  reg     [LK_ALLOC_LOADS_MAX-1:0] lq_picked;  // first, second, last
  reg                              sq_picked;
  reg     [        LQ_ENTRIES-1:0] lq_taken;
  reg     [        SQ_ENTRIES-1:0] sq_taken;
  reg     [LK_ALLOC_LOADS_MAX-1:0] picked_one;  // picks taken by thread 1
  reg     [        LQ_ENTRIES-1:0] lq_taken_one;
  reg     [        SQ_ENTRIES-1:0] sq_taken_one;
  reg     [          LK_TID_W-1:0] lane_thread;
  reg     [         LK_KIND_W-1:0] lane_kind;
  reg     [                   1:0] lq_taken_by                                 [    0:LK_THREADS-1];
  reg                              sq_taken_by                                 [    0:LK_THREADS-1];
  integer                          lane;
  integer                          thread;

  always @(*) begin
    alloc_lq     = {LK_ALLOC_LANES * LK_LQ_IDX_W{1'b0}};
    alloc_sq     = {LK_ALLOC_LANES * LK_SQ_IDX_W{1'b0}};
    alloc_lq_we  = {LK_ALLOC_LANES{1'b0}};
    alloc_sq_we  = {LK_ALLOC_LANES{1'b0}};

    lq_picked    = {LK_ALLOC_LOADS_MAX{1'b0}};
    sq_picked    = 1'b0;
    picked_one   = {LK_ALLOC_LOADS_MAX{1'b0}};
    sq_taken_one = {SQ_ENTRIES{1'b0}};
    for (thread = 0; thread < LK_THREADS; thread = thread + 1) begin
      lq_taken_by[thread] = 2'd0;
      sq_taken_by[thread] = 1'b0;
    end

    // RANKS
    // Ranks count valid lanes, ready or not, to keep the ready off the index mux. A load lane
    // past the lane limits gets no pick, which keeps the free vectors exact.
    load_rank[0] = {{(LK_ALLOC_LANES - 1) {1'b0}}, 1'b1};
    for (lane = 0; lane < LK_ALLOC_LANES; lane = lane + 1) begin
      lane_thread = alloc_thread[lane*LK_TID_W+:LK_TID_W];
      lane_kind = alloc_kind[lane*LK_KIND_W+:LK_KIND_W];
      lane_ok[lane] = alloc_valid[lane] & ready_q[lane_thread];
      lane_load[lane] = lane_ok[lane] & (lane_kind == LK_KIND_LOAD);
      lane_store[lane] = lane_ok[lane] & (lane_kind != LK_KIND_LOAD);
      load_kind[lane] = alloc_valid[lane] & (lane_kind == LK_KIND_LOAD);
      store_kind[lane] = alloc_valid[lane] & (lane_kind != LK_KIND_LOAD);
      load_rank[lane+1] = load_kind[lane] ? load_rank[lane] << 1 : load_rank[lane];
      lane_pick[lane] = {LK_ALLOC_LOADS_MAX{load_kind[lane]}} &
          load_rank[lane][LK_ALLOC_LOADS_MAX-1:0];
    end

    // LANES
    // The index follows the lane's rank whatever the lane holds, because only a load lane that
    // transfers uses it. It then depends on the lanes below alone.
    for (lane = 0; lane < LK_ALLOC_LANES; lane = lane + 1) begin
      lane_thread = alloc_thread[lane*LK_TID_W+:LK_TID_W];
      alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W] =
          ({LK_LQ_IDX_W{load_rank[lane][0]}} & lq_first_index_q) |
          ({LK_LQ_IDX_W{load_rank[lane][1]}} & lq_second_index_q) |
          ({LK_LQ_IDX_W{load_rank[lane][2]}} & lq_last_index_q);
      alloc_lq_we[lane] = lane_load[lane] & (|lane_pick[lane]);
      lq_picked = lq_picked | ({LK_ALLOC_LOADS_MAX{lane_load[lane]}} & lane_pick[lane]);
      picked_one = picked_one |
          ({LK_ALLOC_LOADS_MAX{lane_load[lane] && lane_thread == 1'b1}} & lane_pick[lane]);
      for (thread = 0; thread < LK_THREADS; thread = thread + 1)
      if (alloc_lq_we[lane] && lane_thread == thread[LK_TID_W-1:0])
        lq_taken_by[thread] = lq_taken_by[thread] + 2'd1;

      store_first[lane] = store_kind[lane] & ~|(store_kind & ~({LK_ALLOC_LANES{1'b1}} << lane));
      if (store_first[lane]) alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W] = sq_first_index_q;
      alloc_sq_we[lane] = lane_store[lane] & store_first[lane];
      sq_picked = sq_picked | alloc_sq_we[lane];
      for (thread = 0; thread < LK_THREADS; thread = thread + 1)
      if (alloc_sq_we[lane] && lane_thread == thread[LK_TID_W-1:0]) sq_taken_by[thread] = 1'b1;
      if (alloc_sq_we[lane] && lane_thread == 1'b1) sq_taken_one = sq_first_hot_q;
    end

    lq_taken = ({LQ_ENTRIES{lq_picked[0]}} & lq_first_hot_q) |
        ({LQ_ENTRIES{lq_picked[1]}} & lq_second_hot_q) |
        ({LQ_ENTRIES{lq_picked[2]}} & lq_last_hot_q);
    lq_taken_one = ({LQ_ENTRIES{picked_one[0]}} & lq_first_hot_q) |
        ({LQ_ENTRIES{picked_one[1]}} & lq_second_hot_q) |
        ({LQ_ENTRIES{picked_one[2]}} & lq_last_hot_q);
    sq_taken = {SQ_ENTRIES{sq_picked}} & sq_first_hot_q;
  end

  // picks for the LQ age matrix
  assign alloc_lq_pick = {lq_last_hot_q, lq_second_hot_q, lq_first_hot_q};
  assign alloc_lq_take = lq_picked;

  // FREES PER THREAD
  function [LK_LQ_CNT_W-1:0] lq_ones;
    input [LQ_ENTRIES-1:0] bits;
    integer position;
    begin
      lq_ones = {LK_LQ_CNT_W{1'b0}};
      for (position = 0; position < LQ_ENTRIES; position = position + 1)
      lq_ones = lq_ones + {{(LK_LQ_CNT_W - 1) {1'b0}}, bits[position]};
    end
  endfunction

  function [LK_SQ_CNT_W-1:0] sq_ones;
    input [SQ_ENTRIES-1:0] bits;
    integer position;
    begin
      sq_ones = {LK_SQ_CNT_W{1'b0}};
      for (position = 0; position < SQ_ENTRIES; position = position + 1)
      sq_ones = sq_ones + {{(LK_SQ_CNT_W - 1) {1'b0}}, bits[position]};
    end
  endfunction

  wire [LQ_ENTRIES-1:0] lq_freed = lq_free & ~lq_free_q;
  wire [SQ_ENTRIES-1:0] sq_freed = sq_free & ~sq_free_q;
  wire [LK_LQ_CNT_W-1:0] lq_freed_by0 = lq_ones(lq_freed & ~lq_owner_q);
  wire [LK_LQ_CNT_W-1:0] lq_freed_by1 = lq_ones(lq_freed & lq_owner_q);
  wire [LK_SQ_CNT_W-1:0] sq_freed_by0 = sq_ones(sq_freed & ~sq_owner_q);
  wire [LK_SQ_CNT_W-1:0] sq_freed_by1 = sq_ones(sq_freed & sq_owner_q);

  // NEXT COUNTS
  // The frees are known early, so the counts and the room are formed for every number of
  // entries the lanes can take, and the lanes only select among them. The lane limits leave
  // the other combinations unused.
  wire [LK_LQ_CNT_W-1:0] lq_base0 = lq_count_q[0] - lq_freed_by0;
  wire [LK_LQ_CNT_W-1:0] lq_base1 = lq_count_q[1] - lq_freed_by1;
  wire [LK_SQ_CNT_W-1:0] sq_base0 = sq_count_q[0] - sq_freed_by0;
  wire [LK_SQ_CNT_W-1:0] sq_base1 = sq_count_q[1] - sq_freed_by1;
  wire [LK_LQ_CNT_W-1:0] lq_plus0[0:LK_ALLOC_LOADS_MAX];
  wire [LK_LQ_CNT_W-1:0] lq_plus1[0:LK_ALLOC_LOADS_MAX];
  wire [LK_SQ_CNT_W-1:0] sq_plus0[0:LK_ALLOC_STORES_MAX];
  wire [LK_SQ_CNT_W-1:0] sq_plus1[0:LK_ALLOC_STORES_MAX];

  genvar taken0;
  genvar taken1;
  generate
    for (taken0 = 0; taken0 <= LK_ALLOC_LOADS_MAX; taken0 = taken0 + 1) begin : g_lq_plus
      localparam [LK_LQ_CNT_W-1:0] TAKEN = taken0;
      assign lq_plus0[taken0] = lq_base0 + TAKEN;
      assign lq_plus1[taken0] = lq_base1 + TAKEN;
    end
    for (taken0 = 0; taken0 <= LK_ALLOC_STORES_MAX; taken0 = taken0 + 1) begin : g_sq_plus
      localparam [LK_SQ_CNT_W-1:0] TAKEN = taken0;
      assign sq_plus0[taken0] = sq_base0 + TAKEN;
      assign sq_plus1[taken0] = sq_base1 + TAKEN;
    end
  endgenerate

  wire [LK_LQ_CNT_W-1:0] lq_count0_d = lq_plus0[lq_taken_by[0]];
  wire [LK_LQ_CNT_W-1:0] lq_count1_d = lq_plus1[lq_taken_by[1]];
  wire [LK_SQ_CNT_W-1:0] sq_count0_d = sq_plus0[sq_taken_by[0]];
  wire [LK_SQ_CNT_W-1:0] sq_count1_d = sq_plus1[sq_taken_by[1]];

  // ROOM FOR A FULL GROUP
  wire miss0 = dc_mshr_count[0+:LK_MSHR_IDX_W] > LK_MISS_CAP_MSHRS[LK_MSHR_IDX_W-1:0];
  wire miss1 = dc_mshr_count[LK_MSHR_IDX_W+:LK_MSHR_IDX_W] > LK_MISS_CAP_MSHRS[LK_MSHR_IDX_W-1:0];
  wire [1:0] lq_room_by[0:(LK_ALLOC_LOADS_MAX+1)*(LK_ALLOC_LOADS_MAX+1)-1];
  wire [1:0] sq_room_by[0:(LK_ALLOC_STORES_MAX+1)*(LK_ALLOC_STORES_MAX+1)-1];

  generate
    for (taken0 = 0; taken0 <= LK_ALLOC_LOADS_MAX; taken0 = taken0 + 1) begin : g_lq_room0
      for (taken1 = 0; taken1 <= LK_ALLOC_LOADS_MAX; taken1 = taken1 + 1) begin : g_lq_room1
        if (taken0 + taken1 > LK_ALLOC_LOADS_MAX) begin : g_beyond
          assign lq_room_by[taken0*(LK_ALLOC_LOADS_MAX+1)+taken1] = 2'b00;
        end else begin : g_room
          lk_alloc_room #(
              .COUNT_W (LK_LQ_CNT_W),
              .RESERVED(LK_LQ_RSV),
              .SHARED  (LK_LQ_SHARED),
              .CAP     (LK_LQ_CAP),
              .MISS_CAP(LK_LQ_MISS_CAP),
              .GROUP   (LK_ALLOC_LOADS_MAX)
          ) u_lq_room (
              .count0(lq_plus0[taken0]),
              .count1(lq_plus1[taken1]),
              .miss0 (miss0),
              .miss1 (miss1),
              .room  (lq_room_by[taken0*(LK_ALLOC_LOADS_MAX+1)+taken1])
          );
        end
      end
    end
    for (taken0 = 0; taken0 <= LK_ALLOC_STORES_MAX; taken0 = taken0 + 1) begin : g_sq_room0
      for (taken1 = 0; taken1 <= LK_ALLOC_STORES_MAX; taken1 = taken1 + 1) begin : g_sq_room1
        if (taken0 + taken1 > LK_ALLOC_STORES_MAX) begin : g_beyond
          assign sq_room_by[taken0*(LK_ALLOC_STORES_MAX+1)+taken1] = 2'b00;
        end else begin : g_room
          lk_alloc_room #(
              .COUNT_W (LK_SQ_CNT_W),
              .RESERVED(LK_SQ_RSV),
              .SHARED  (LK_SQ_SHARED),
              .CAP     (LK_SQ_CAP),
              .MISS_CAP(LK_SQ_MISS_CAP),
              .GROUP   (LK_ALLOC_STORES_MAX)
          ) u_sq_room (
              .count0(sq_plus0[taken0]),
              .count1(sq_plus1[taken1]),
              .miss0 (miss0),
              .miss1 (miss1),
              .room  (sq_room_by[taken0*(LK_ALLOC_STORES_MAX+1)+taken1])
          );
        end
      end
    end
  endgenerate

  wire [1:0] lq_room = lq_room_by[{lq_taken_by[0], lq_taken_by[1]}];
  wire [1:0] sq_room = sq_room_by[{sq_taken_by[0], sq_taken_by[1]}];

  // NEXT FREE VECTORS AND PICKS
  // The free entries other than this cycle's picks are searched without waiting for the
  // lanes, and the takes then only choose among those results and the untaken picks.
  wire [LQ_ENTRIES-1:0] lq_free_d = (lq_free_q & ~lq_taken) | lq_freed;
  wire [SQ_ENTRIES-1:0] sq_free_d = (sq_free_q & ~sq_taken) | sq_freed;
  wire [LQ_ENTRIES-1:0] lq_rest = (lq_free_q | lq_free) &
      ~(lq_first_hot_q | lq_second_hot_q | lq_last_hot_q);
  wire [SQ_ENTRIES-1:0] sq_rest = (sq_free_q | sq_free) & ~sq_first_hot_q;
  wire [LQ_ENTRIES-1:0] lq_first_hot_d;
  wire [LQ_ENTRIES-1:0] lq_second_hot_d;
  wire [LQ_ENTRIES-1:0] lq_last_hot_d;
  wire [LK_LQ_IDX_W-1:0] lq_first_index_d;
  wire [LK_LQ_IDX_W-1:0] lq_second_index_d;
  wire [LK_LQ_IDX_W-1:0] lq_last_index_d;

  lk_alloc_next #(
      .WIDTH  (LQ_ENTRIES),
      .INDEX_W(LK_LQ_IDX_W)
  ) u_lq_next (
      .rest      (lq_rest),
      .pick_hot  ({lq_last_hot_q, lq_second_hot_q, lq_first_hot_q}),
      .pick_index({lq_last_index_q, lq_second_index_q, lq_first_index_q}),
      .take      (lq_picked),
      .next_hot  ({lq_last_hot_d, lq_second_hot_d, lq_first_hot_d}),
      .next_index({lq_last_index_d, lq_second_index_d, lq_first_index_d})
  );

  // lowest free SQ entry only
  wire [ SQ_ENTRIES-1:0] sq_rest_hot;
  wire [LK_SQ_IDX_W-1:0] sq_rest_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SQ_ENTRIES-1:0] sq_second_hot_unused;
  wire [ SQ_ENTRIES-1:0] sq_last_hot_unused;
  wire [LK_SQ_IDX_W-1:0] sq_second_index_unused;
  wire [LK_SQ_IDX_W-1:0] sq_last_index_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  lk_alloc_pick #(
      .WIDTH  (SQ_ENTRIES),
      .INDEX_W(LK_SQ_IDX_W)
  ) u_sq_pick (
      .free        (sq_rest),
      .first_hot   (sq_rest_hot),
      .second_hot  (sq_second_hot_unused),
      .last_hot    (sq_last_hot_unused),
      .first_index (sq_rest_index),
      .second_index(sq_second_index_unused),
      .last_index  (sq_last_index_unused)
  );

  wire sq_keep_first = (|sq_first_hot_q) && !sq_picked &&
      (!(|sq_rest_hot) || sq_first_index_q < sq_rest_index);
  wire [SQ_ENTRIES-1:0] sq_first_hot_d = sq_keep_first ? sq_first_hot_q : sq_rest_hot;
  wire [LK_SQ_IDX_W-1:0] sq_first_index_d = sq_keep_first ? sq_first_index_q : sq_rest_index;

  // PICK RESET VALUES
  // Every entry is free after reset, so the picks start at the lowest two and the highest.
  localparam [LQ_ENTRIES-1:0] LQ_FIRST_RESET = {{(LQ_ENTRIES - 1) {1'b0}}, 1'b1};
  localparam [LQ_ENTRIES-1:0] LQ_SECOND_RESET = {{(LQ_ENTRIES - 2) {1'b0}}, 2'b10};
  localparam [LQ_ENTRIES-1:0] LQ_LAST_RESET = {1'b1, {(LQ_ENTRIES - 1) {1'b0}}};
  localparam integer LQ_LAST_INT = LQ_ENTRIES - 1;
  localparam [LK_LQ_IDX_W-1:0] LQ_LAST_INDEX = LQ_LAST_INT[LK_LQ_IDX_W-1:0];
  localparam [SQ_ENTRIES-1:0] SQ_FIRST_RESET = {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1};

  // OWNERS
  wire [LQ_ENTRIES-1:0] lq_owner_d = (lq_owner_q & ~lq_taken) | lq_taken_one;
  wire [SQ_ENTRIES-1:0] sq_owner_d = (sq_owner_q & ~sq_taken) | sq_taken_one;

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_free_q         <= {LQ_ENTRIES{1'b1}};
      sq_free_q         <= {SQ_ENTRIES{1'b1}};
      lq_owner_q        <= {LQ_ENTRIES{1'b0}};
      sq_owner_q        <= {SQ_ENTRIES{1'b0}};
      lq_count_q[0]     <= {LK_LQ_CNT_W{1'b0}};
      lq_count_q[1]     <= {LK_LQ_CNT_W{1'b0}};
      sq_count_q[0]     <= {LK_SQ_CNT_W{1'b0}};
      sq_count_q[1]     <= {LK_SQ_CNT_W{1'b0}};
      ready_q           <= {LK_THREADS{1'b0}};
      lq_first_hot_q    <= LQ_FIRST_RESET;
      lq_second_hot_q   <= LQ_SECOND_RESET;
      lq_last_hot_q     <= LQ_LAST_RESET;
      lq_first_index_q  <= {LK_LQ_IDX_W{1'b0}};
      lq_second_index_q <= {{(LK_LQ_IDX_W - 1) {1'b0}}, 1'b1};
      lq_last_index_q   <= LQ_LAST_INDEX;
      sq_first_hot_q    <= SQ_FIRST_RESET;
      sq_first_index_q  <= {LK_SQ_IDX_W{1'b0}};
    end else begin
      lq_free_q         <= lq_free_d;
      sq_free_q         <= sq_free_d;
      lq_owner_q        <= lq_owner_d;
      sq_owner_q        <= sq_owner_d;
      lq_count_q[0]     <= lq_count0_d;
      lq_count_q[1]     <= lq_count1_d;
      sq_count_q[0]     <= sq_count0_d;
      sq_count_q[1]     <= sq_count1_d;
      ready_q           <= lq_room & sq_room;
      lq_first_hot_q    <= lq_first_hot_d;
      lq_second_hot_q   <= lq_second_hot_d;
      lq_last_hot_q     <= lq_last_hot_d;
      lq_first_index_q  <= lq_first_index_d;
      lq_second_index_q <= lq_second_index_d;
      lq_last_index_q   <= lq_last_index_d;
      sq_first_hot_q    <= sq_first_hot_d;
      sq_first_index_q  <= sq_first_index_d;
    end
  end

  // OUTPUTS
  assign alloc_ready = ready_q;
  assign alloc_lq_count = {lq_count_q[1], lq_count_q[0]};
  assign alloc_sq_count = {sq_count_q[1], sq_count_q[0]};

endmodule

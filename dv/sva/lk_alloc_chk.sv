// Bound checker of the allocation unit.
module lk_alloc_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alloc_valid,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [1:0] alloc_ready,
    input logic [3:0] alloc_lq_we,
    input logic [3:0] alloc_sq_we,
    input logic [4*$clog2(LQ_ENTRIES)-1:0] alloc_lq,
    input logic [4*$clog2(SQ_ENTRIES)-1:0] alloc_sq,
    input logic [3*LQ_ENTRIES-1:0] alloc_lq_pick,
    input logic [2:0] alloc_lq_take,
    input logic [7:0] dc_mshr_count,
    input logic [LQ_ENTRIES-1:0] lq_free,
    input logic [SQ_ENTRIES-1:0] sq_free,
    input logic [LQ_ENTRIES-1:0] lq_free_q,
    input logic [SQ_ENTRIES-1:0] sq_free_q,
    input logic [LQ_ENTRIES-1:0] lq_owner_q,
    input logic [SQ_ENTRIES-1:0] sq_owner_q,
    input logic [LQ_ENTRIES-1:0] lq_first_hot_q,
    input logic [LQ_ENTRIES-1:0] lq_second_hot_q,
    input logic [LQ_ENTRIES-1:0] lq_last_hot_q,
    input logic [$clog2(LQ_ENTRIES)-1:0] lq_first_index_q,
    input logic [$clog2(LQ_ENTRIES)-1:0] lq_second_index_q,
    input logic [$clog2(LQ_ENTRIES)-1:0] lq_last_index_q,
    input logic [SQ_ENTRIES-1:0] sq_first_hot_q,
    input logic [$clog2(SQ_ENTRIES)-1:0] sq_first_index_q,
    input logic [2*$clog2(LQ_ENTRIES+1)-1:0] alloc_lq_count,
    input logic [2*$clog2(SQ_ENTRIES+1)-1:0] alloc_sq_count
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  // LANE DECODE
  logic [3:0] lane_load, lane_store;
  int loads, stores;
  always_comb begin
    loads  = 0;
    stores = 0;
    for (int lane = 0; lane < 4; lane++) begin
      lane_load[lane]  = alloc_valid[lane] && alloc_kind[lane*3+:3] == LK_KIND_LOAD;
      lane_store[lane] = alloc_valid[lane] && alloc_kind[lane*3+:3] != LK_KIND_LOAD;
      loads += lane_load[lane];
      stores += lane_store[lane];
    end
  end

  function automatic int held(input logic [LQ_ENTRIES+SQ_ENTRIES-1:0] bits, input int width,
                              input logic [LQ_ENTRIES+SQ_ENTRIES-1:0] owner, input int thread);
    held = 0;
    for (int i = 0; i < width; i++) if (!bits[i] && owner[i] == thread[0]) held++;
  endfunction

  wire [LK_LQ_CNT_W-1:0] lq_count0 = alloc_lq_count[0+:LK_LQ_CNT_W];
  wire [LK_LQ_CNT_W-1:0] lq_count1 = alloc_lq_count[LK_LQ_CNT_W+:LK_LQ_CNT_W];
  wire [LK_SQ_CNT_W-1:0] sq_count0 = alloc_sq_count[0+:LK_SQ_CNT_W];
  wire [LK_SQ_CNT_W-1:0] sq_count1 = alloc_sq_count[LK_SQ_CNT_W+:LK_SQ_CNT_W];

  function automatic int over(input int count, input int reserved);
    over = count > reserved ? count - reserved : 0;
  endfunction

  function automatic logic fits(input int held, input int other, input int reserved,
                                input int shared, input int cap, input int group);
    int spare;
    spare = held < reserved ? reserved - held : 0;
    fits = held + group <= cap && group <= spare + shared - over(held, reserved) -
        over(other, reserved);
  endfunction

  // PROTOCOL
  a_lane_limits :
  assert property (@(posedge clk) disable iff (!rst_n) loads <= 3 && stores <= 1);

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    // A valid lane of a thread that is not ready does not transfer.
    a_write_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we[lane] || alloc_sq_we[lane] |->
      alloc_valid[lane] && alloc_ready[alloc_thread[lane]]);
    a_lq_write_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we[lane] |-> alloc_kind[lane*3+:3] == LK_KIND_LOAD && !alloc_sq_we[lane]);
    a_ready_lane_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[lane] && alloc_ready[alloc_thread[lane]] && loads <= 3 && stores <= 1 |->
      alloc_lq_we[lane] || alloc_sq_we[lane]);
    a_lq_index_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we[lane] |-> lq_free_q[alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]]);
    a_sq_index_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we[lane] |-> sq_free_q[alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]]);
    for (genvar other = lane + 1; other < 4; other++) begin : g_other
      a_lq_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        alloc_lq_we[lane] && alloc_lq_we[other] |->
        alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W] != alloc_lq[other*LK_LQ_IDX_W+:LK_LQ_IDX_W]);
    end
  end

  // REGISTERED PICKS
  // The picks carried from the previous cycle must equal a fresh search of the free vector.
  logic [LQ_ENTRIES-1:0] lq_first_ref, lq_second_ref, lq_last_ref;
  logic [SQ_ENTRIES-1:0] sq_first_ref;
  int lq_first_at, lq_second_at, lq_last_at, sq_first_at;
  always_comb begin
    lq_first_ref = '0;
    lq_second_ref = '0;
    lq_last_ref = '0;
    sq_first_ref = '0;
    lq_first_at = 0;
    lq_second_at = 0;
    lq_last_at = 0;
    sq_first_at = 0;
    for (int i = LQ_ENTRIES - 1; i >= 0; i--)
    if (lq_free_q[i]) begin
      lq_second_ref = lq_first_ref;
      lq_second_at = lq_first_at;
      lq_first_ref = '0;
      lq_first_ref[i] = 1'b1;
      lq_first_at = i;
    end
    for (int i = 0; i < LQ_ENTRIES; i++)
    if (lq_free_q[i]) begin
      lq_last_ref = '0;
      lq_last_ref[i] = 1'b1;
      lq_last_at = i;
    end
    for (int i = SQ_ENTRIES - 1; i >= 0; i--)
    if (sq_free_q[i]) begin
      sq_first_ref = '0;
      sq_first_ref[i] = 1'b1;
      sq_first_at = i;
    end
  end

  a_lq_picks :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_first_hot_q == lq_first_ref && lq_second_hot_q == lq_second_ref &&
    lq_last_hot_q == lq_last_ref);
  a_lq_pick_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lq_first_ref == '0 || lq_first_index_q == lq_first_at) &&
    (lq_second_ref == '0 || lq_second_index_q == lq_second_at) &&
    (lq_last_ref == '0 || lq_last_index_q == lq_last_at));
  a_sq_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_first_hot_q == sq_first_ref && (sq_first_ref == '0 || sq_first_index_q == sq_first_at));

  // The picks offered to the LQ are the registered ones, and the taken picks, in pick order,
  // are the entries written in lane order.
  a_lq_pick_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_lq_pick == {lq_last_hot_q, lq_second_hot_q, lq_first_hot_q});

  logic [LQ_ENTRIES-1:0] written_hot[3], taken_hot[3];
  always_comb begin
    int writes, takes;
    writes = 0;
    takes  = 0;
    for (int k = 0; k < 3; k++) begin
      written_hot[k] = '0;
      taken_hot[k]   = '0;
    end
    for (int lane = 0; lane < 4; lane++)
    if (alloc_lq_we[lane] && writes < 3) begin
      written_hot[writes][alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]] = 1'b1;
      writes++;
    end
    for (int k = 0; k < 3; k++)
    if (alloc_lq_take[k]) begin
      taken_hot[takes] = alloc_lq_pick[k*LQ_ENTRIES+:LQ_ENTRIES];
      takes++;
    end
  end

  a_lq_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    written_hot[0] == taken_hot[0] && written_hot[1] == taken_hot[1] &&
    written_hot[2] == taken_hot[2]);

  // RESET
  // Readies are registers that reset low and rise at the first edge after the release. The
  // check in reset samples at the falling edge, because at the start of a run the registers
  // only take their reset value at the first rising edge.
  a_ready_in_reset :
  assert property (@(negedge clk) !rst_n |-> alloc_ready == 2'b00);

  a_lq_free_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) (lq_free & lq_free_q) == '0);
  a_sq_free_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) (sq_free & sq_free_q) == '0);

  // NO ENTRY LOST OR HELD TWICE
  a_lq_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    held(lq_free_q, LQ_ENTRIES, lq_owner_q, 0) == lq_count0 &&
    held(lq_free_q, LQ_ENTRIES, lq_owner_q, 1) == lq_count1);
  a_sq_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    held(sq_free_q, SQ_ENTRIES, sq_owner_q, 0) == sq_count0 &&
    held(sq_free_q, SQ_ENTRIES, sq_owner_q, 1) == sq_count1);

  // ENTRIES HELD, FROM THE PORTS
  // As in the formal allocation proof, an entry is held from the cycle after a lane writes it
  // until the cycle after its queue frees it, and the free vectors, owners and counts follow.
  logic [LQ_ENTRIES-1:0] port_lq_held, port_lq_one, lq_written, lq_written_one;
  logic [SQ_ENTRIES-1:0] port_sq_held, port_sq_one, sq_written, sq_written_one;
  logic lq_twice, sq_twice, sq_out_of_range;
  int port_lq_count[2], port_sq_count[2];

  always_comb begin
    lq_written = '0;
    sq_written = '0;
    lq_written_one = '0;
    sq_written_one = '0;
    lq_twice = 1'b0;
    sq_twice = 1'b0;
    sq_out_of_range = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_lq_we[lane]) begin
        lq_twice |= port_lq_held[alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]] ||
            lq_written[alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]];
        lq_written[alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]] = 1'b1;
        if (alloc_thread[lane]) lq_written_one[alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W]] = 1'b1;
      end
      if (alloc_sq_we[lane]) begin
        if (alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W] >= SQ_ENTRIES) begin
          sq_out_of_range = 1'b1;
        end else begin
          sq_twice |= port_sq_held[alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]] ||
              sq_written[alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]];
          sq_written[alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]] = 1'b1;
          if (alloc_thread[lane]) sq_written_one[alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W]] = 1'b1;
        end
      end
    end
    port_lq_count = '{0, 0};
    port_sq_count = '{0, 0};
    for (int i = 0; i < LQ_ENTRIES; i++) if (port_lq_held[i]) port_lq_count[port_lq_one[i]]++;
    for (int i = 0; i < SQ_ENTRIES; i++) if (port_sq_held[i]) port_sq_count[port_sq_one[i]]++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_lq_held <= '0;
      port_sq_held <= '0;
      port_lq_one  <= '0;
      port_sq_one  <= '0;
    end else begin
      port_lq_held <= (port_lq_held & ~lq_free) | lq_written;
      port_sq_held <= (port_sq_held & ~sq_free) | sq_written;
      port_lq_one  <= (port_lq_one & ~lq_written) | lq_written_one;
      port_sq_one  <= (port_sq_one & ~sq_written) | sq_written_one;
    end
  end

  a_port_free_vectors :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_free_q == ~port_lq_held && sq_free_q == ~port_sq_held);
  a_port_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lq_owner_q & port_lq_held) == (port_lq_one & port_lq_held) &&
    (sq_owner_q & port_sq_held) == (port_sq_one & port_sq_held));
  a_port_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_count0 == port_lq_count[0] && lq_count1 == port_lq_count[1] &&
    sq_count0 == port_sq_count[0] && sq_count1 == port_sq_count[1]);
  a_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !lq_twice && !sq_twice && !sq_out_of_range);

  // RESERVATIONS AND CAPS
  a_lq_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    over(lq_count0, LK_LQ_RSV) + over(lq_count1, LK_LQ_RSV) <= LK_LQ_SHARED);
  a_sq_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    over(sq_count0, LK_SQ_RSV) + over(sq_count1, LK_SQ_RSV) <= LK_SQ_SHARED);
  a_lq_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_count0 <= LK_LQ_CAP && lq_count1 <= LK_LQ_CAP);
  a_sq_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_count0 <= LK_SQ_CAP && sq_count1 <= LK_SQ_CAP);

  // A group is checked against the MSHR counts of the cycle before it, which set its ready.
  for (genvar thread = 0; thread < 2; thread++) begin : g_thread
    wire [LK_LQ_CNT_W-1:0] lq_held = alloc_lq_count[thread*LK_LQ_CNT_W+:LK_LQ_CNT_W];
    wire [LK_SQ_CNT_W-1:0] sq_held = alloc_sq_count[thread*LK_SQ_CNT_W+:LK_SQ_CNT_W];
    int lq_taken, sq_taken;
    always_comb begin
      lq_taken = 0;
      sq_taken = 0;
      for (int lane = 0; lane < 4; lane++) begin
        lq_taken += alloc_lq_we[lane] && alloc_thread[lane] == thread;
        sq_taken += alloc_sq_we[lane] && alloc_thread[lane] == thread;
      end
    end
    a_lq_group_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      lq_taken > 0 |-> lq_held + lq_taken <=
      ($past(dc_mshr_count[thread*4+:4]) > 3 ? LK_LQ_MISS_CAP : LK_LQ_CAP));
    a_sq_group_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      sq_taken > 0 |-> sq_held + sq_taken <=
      ($past(dc_mshr_count[thread*4+:4]) > 3 ? LK_SQ_MISS_CAP : LK_SQ_CAP));
    // The queues are empty after reset, so only a miss cap below one group can keep it low.
    // The release is taken from sampled values, because the synchronized reset rises at a
    // clock edge, where the disable condition already sees it high.
    a_ready_after_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rst_n) |-> !alloc_ready[thread] ##1
      (alloc_ready[thread] || $past(dc_mshr_count[thread*4+:4]) > 3 &&
       (LK_LQ_MISS_CAP < 3 || LK_SQ_MISS_CAP < 1)));
    // A high ready means that a full group fits under the counts and the MSHR counts that set it.
    a_ready_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && alloc_ready[thread] |->
      fits(lq_held, alloc_lq_count[(1-thread)*LK_LQ_CNT_W+:LK_LQ_CNT_W], LK_LQ_RSV, LK_LQ_SHARED,
           $past(dc_mshr_count[thread*4+:4]) > 3 ? LK_LQ_MISS_CAP : LK_LQ_CAP, 3) &&
      fits(sq_held, alloc_sq_count[(1-thread)*LK_SQ_CNT_W+:LK_SQ_CNT_W], LK_SQ_RSV, LK_SQ_SHARED,
           $past(dc_mshr_count[thread*4+:4]) > 3 ? LK_SQ_MISS_CAP : LK_SQ_CAP, 1));
    a_reserve_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && lq_held + 3 <= LK_LQ_RSV && sq_held + 1 <= LK_SQ_RSV |-> alloc_ready[thread]);
  end

endmodule

bind lk_alloc lk_alloc_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_alloc_chk (
    .*
);

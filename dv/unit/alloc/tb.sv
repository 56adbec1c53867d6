module tb;

  parameter LQ_ENTRIES = 72;
  parameter SQ_ENTRIES = 56;
  parameter FLT_COUNTERS = 512;
  parameter CYCLES = 20000;

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [3:0] alloc_valid;
  logic [3:0] alloc_thread;
  logic [11:0] alloc_kind;
  wire [1:0] alloc_ready;
  wire [4*LK_LQ_IDX_W-1:0] alloc_lq;
  wire [4*LK_SQ_IDX_W-1:0] alloc_sq;
  wire [3*LQ_ENTRIES-1:0] alloc_lq_pick;
  wire [2:0] alloc_lq_take;
  wire [3:0] alloc_lq_we;
  wire [3:0] alloc_sq_we;
  logic [7:0] dc_mshr_count;
  logic [LQ_ENTRIES-1:0] lq_free;
  logic [SQ_ENTRIES-1:0] sq_free;
  wire [2*LK_LQ_CNT_W-1:0] alloc_lq_count;
  wire [2*LK_SQ_CNT_W-1:0] alloc_sq_count;

  lk_alloc #(
      .LQ_ENTRIES  (LQ_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .FLT_COUNTERS(FLT_COUNTERS)
  ) dut (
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

  // REFERENCE MODEL
  // Entry state: -1 free, otherwise the owning thread.
  int lq_owner[LQ_ENTRIES];
  int sq_owner[SQ_ENTRIES];
  int lq_held[2], sq_held[2];
  bit ready_model[2];
  int errors = 0;

  // Rule of the unit note: n + k within the cap, and k within the spare reserved plus free shared.
  function automatic bit fits(input int held_self, input int held_other, input int k,
                              input int reserved, input int shared, input int cap);
    int over_self, over_other, spare;
    over_self = held_self > reserved ? held_self - reserved : 0;
    over_other = held_other > reserved ? held_other - reserved : 0;
    spare = held_self < reserved ? reserved - held_self : 0;
    return (held_self + k <= cap) && (k <= spare + shared - over_self - over_other);
  endfunction

  function automatic void model_reset();
    foreach (lq_owner[i]) lq_owner[i] = -1;
    foreach (sq_owner[i]) sq_owner[i] = -1;
    lq_held = '{0, 0};
    sq_held = '{0, 0};
    ready_model = '{0, 0};
  endfunction

  function automatic int lowest_free(input bit from_top, input int skip);
    if (!from_top) begin
      for (int i = 0; i < LQ_ENTRIES; i++) if (lq_owner[i] < 0 && i != skip) return i;
    end else begin
      for (int i = LQ_ENTRIES - 1; i >= 0; i--) if (lq_owner[i] < 0) return i;
    end
    return -1;
  endfunction

  // COVERAGE OF THE EDGES
  int cover_cap_block, cover_shared_block, cover_miss_block, cover_both, cover_rsv_only;
  int cover_full_group, cover_burst_free, cover_unready, cover_unready_shift;

  // STIMULUS
  int mode;  // 0 balanced, 1 thread 0 hog, 2 thread 1 hog, 3 drain, 4 fill both
  int mshr[2];
  int expect_lq[4], expect_sq[4];
  bit expect_lq_we[4], expect_sq_we[4];

  task automatic drive_cycle();
    int loads_left, stores_left, thread, lane_count, picks, first, unready_loads;
    bit want[2];
    bit written[2];
    int writes;
    int lq_taken_by[2], sq_taken_by[2];

    // Group within the readies and the lane limits.
    alloc_valid = '0;
    alloc_thread = '0;
    alloc_kind = '0;
    // A thread that is not ready still offers lanes now and then. They must not transfer.
    want[0] = ready_model[0] ? (mode != 2 || $urandom_range(0, 3) == 0) && mode != 3 :
        $urandom_range(0, 3) == 0;
    want[1] = ready_model[1] ? (mode != 1 || $urandom_range(0, 3) == 0) && mode != 3 :
        $urandom_range(0, 3) == 0;
    loads_left = 3;
    stores_left = 1;
    unready_loads = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (!(want[0] || want[1]) || $urandom_range(0, 9) < 2) continue;
      thread = (want[0] && want[1]) ? $urandom_range(0, 1) : (want[1] ? 1 : 0);
      if (loads_left > 0 && (stores_left == 0 || $urandom_range(0, 3) != 0)) begin
        alloc_valid[lane] = 1'b1;
        alloc_thread[lane] = thread[0];
        alloc_kind[lane*3+:3] = LK_KIND_LOAD;
        loads_left--;
      end else if (stores_left > 0) begin
        alloc_valid[lane] = 1'b1;
        alloc_thread[lane] = thread[0];
        alloc_kind[lane*3+:3] = 3'($urandom_range(1, 5));
        stores_left--;
      end
    end

    // Frees of held entries, some cycles in bursts.
    lq_free = '0;
    sq_free = '0;
    begin
      int rate;
      rate = (mode == 3) ? 400 : (mode == 4 ? 20 : (mode == 0 ? 80 : 8));
      if ($urandom_range(0, 199) == 0) begin
        rate = 1000;
        cover_burst_free++;
      end
      foreach (lq_owner[i]) if (lq_owner[i] >= 0 && $urandom_range(0, 999) < rate) lq_free[i] = 1'b1;
      foreach (sq_owner[i]) if (sq_owner[i] >= 0 && $urandom_range(0, 999) < rate) sq_free[i] = 1'b1;
    end

    // MSHR counts change now and then.
    for (int t = 0; t < 2; t++)
    if ($urandom_range(0, 49) == 0) mshr[t] = $urandom_range(0, 3) == 0 ? $urandom_range(4, 12) :
          $urandom_range(0, 3);
    dc_mshr_count = {4'(mshr[1]), 4'(mshr[0])};

    // Expected indices. Load ordinals count every valid load lane, ready or not.
    picks = 0;
    first = lowest_free(0, -1);
    for (int lane = 0; lane < 4; lane++) begin
      bit ready_lane = ready_model[alloc_thread[lane]];
      bit load_lane = alloc_valid[lane] && alloc_kind[lane*3+:3] == LK_KIND_LOAD;
      expect_lq_we[lane] = load_lane && ready_lane;
      expect_sq_we[lane] = alloc_valid[lane] && alloc_kind[lane*3+:3] != LK_KIND_LOAD &&
          ready_lane;
      expect_lq[lane] = -1;
      expect_sq[lane] = -1;
      if (alloc_valid[lane] && !ready_lane) cover_unready++;
      if (expect_lq_we[lane] && picks > 0 && unready_loads > 0) cover_unready_shift++;
      if (load_lane && !ready_lane) unready_loads++;
      if (load_lane) begin
        case (picks)
          0: expect_lq[lane] = first;
          1: expect_lq[lane] = lowest_free(0, first);
          default: expect_lq[lane] = lowest_free(1, -1);
        endcase
        picks++;
      end
      if (expect_sq_we[lane]) begin
        for (int i = SQ_ENTRIES - 1; i >= 0; i--) if (sq_owner[i] < 0) expect_sq[lane] = i;
      end
    end
    writes = 0;
    written = '{0, 0};
    for (int lane = 0; lane < 4; lane++)
    if (expect_lq_we[lane] || expect_sq_we[lane]) begin
      writes++;
      written[alloc_thread[lane]] = 1;
    end
    if (writes == 4) cover_full_group++;
    if (written[0] && written[1]) cover_both++;
  endtask

  task automatic check_and_update();
    int lq_taken_by[2], sq_taken_by[2];
    bit miss[2];

    // Compare outputs of this cycle.
    for (int t = 0; t < 2; t++) begin
      if (alloc_ready[t] !== ready_model[t]) begin
        $error("ready[%0d] is %b, model %b (lq %0d/%0d sq %0d/%0d)", t, alloc_ready[t],
               ready_model[t], lq_held[0], lq_held[1], sq_held[0], sq_held[1]);
        errors++;
      end
      if (alloc_lq_count[t*LK_LQ_CNT_W+:LK_LQ_CNT_W] !== lq_held[t] ||
          alloc_sq_count[t*LK_SQ_CNT_W+:LK_SQ_CNT_W] !== sq_held[t]) begin
        $error("count of thread %0d differs from the model", t);
        errors++;
      end
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_lq_we[lane] !== expect_lq_we[lane] || alloc_sq_we[lane] !== expect_sq_we[lane]) begin
        $error("lane %0d write enables %b%b, model %b%b", lane, alloc_lq_we[lane],
               alloc_sq_we[lane], expect_lq_we[lane], expect_sq_we[lane]);
        errors++;
      end
      if (expect_lq_we[lane] && alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W] !== expect_lq[lane]) begin
        $error("lane %0d lq %0d, model %0d", lane, alloc_lq[lane*LK_LQ_IDX_W+:LK_LQ_IDX_W],
               expect_lq[lane]);
        errors++;
      end
      if (expect_sq_we[lane] && alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W] !== expect_sq[lane]) begin
        $error("lane %0d sq %0d, model %0d", lane, alloc_sq[lane*LK_SQ_IDX_W+:LK_SQ_IDX_W],
               expect_sq[lane]);
        errors++;
      end
    end

    // The taken picks, in pick order, are the written entries in lane order.
    begin
      int written[$];
      int taken[$];
      for (int lane = 0; lane < 4; lane++) if (expect_lq_we[lane]) written.push_back(expect_lq[lane]);
      for (int k = 0; k < 3; k++)
      if (alloc_lq_take[k]) begin
        int at;
        at = -1;
        for (int i = 0; i < LQ_ENTRIES; i++)
        if (alloc_lq_pick[k*LQ_ENTRIES+i]) at = (at < 0) ? i : -2;
        taken.push_back(at);
      end
      if (taken != written) begin
        $error("taken picks %p, model entries %p", taken, written);
        errors++;
      end
    end

    // Model update at the clock edge.
    lq_taken_by = '{0, 0};
    sq_taken_by = '{0, 0};
    for (int lane = 0; lane < 4; lane++) begin
      if (expect_lq_we[lane]) begin
        lq_owner[expect_lq[lane]] = alloc_thread[lane];
        lq_taken_by[alloc_thread[lane]]++;
      end
      if (expect_sq_we[lane]) begin
        sq_owner[expect_sq[lane]] = alloc_thread[lane];
        sq_taken_by[alloc_thread[lane]]++;
      end
    end
    foreach (lq_free[i])
    if (lq_free[i]) begin
      lq_held[lq_owner[i]]--;
      lq_owner[i] = -1;
    end
    foreach (sq_free[i])
    if (sq_free[i]) begin
      sq_held[sq_owner[i]]--;
      sq_owner[i] = -1;
    end
    for (int t = 0; t < 2; t++) begin
      lq_held[t] += lq_taken_by[t];
      sq_held[t] += sq_taken_by[t];
      miss[t] = mshr[t] > 3;
    end
    for (int t = 0; t < 2; t++) begin
      bit lq_ok, sq_ok, lq_ok_uncapped;
      lq_ok = fits(lq_held[t], lq_held[1-t], 3, LK_LQ_RSV, LK_LQ_SHARED,
                   miss[t] ? LK_LQ_MISS_CAP : LK_LQ_CAP);
      sq_ok = fits(sq_held[t], sq_held[1-t], 1, LK_SQ_RSV, LK_SQ_SHARED,
                   miss[t] ? LK_SQ_MISS_CAP : LK_SQ_CAP);
      lq_ok_uncapped = fits(lq_held[t], lq_held[1-t], 3, LK_LQ_RSV, LK_LQ_SHARED, LQ_ENTRIES);
      ready_model[t] = lq_ok && sq_ok;
      if (!ready_model[t]) begin
        if (miss[t] && fits(lq_held[t], lq_held[1-t], 3, LK_LQ_RSV, LK_LQ_SHARED, LK_LQ_CAP) &&
            sq_ok)
          cover_miss_block++;
        else if (!lq_ok_uncapped && lq_held[t] + 3 <= LK_LQ_CAP) cover_shared_block++;
        else if (lq_held[t] + 3 > LK_LQ_CAP) cover_cap_block++;
      end
      if (ready_model[t] && lq_held[t] < LK_LQ_RSV && lq_held[1-t] >= LK_LQ_CAP - 3)
        cover_rsv_only++;
    end
  endtask

  // MAIN
  int seed_mode_cycles;
  initial begin
    model_reset();
    mshr = '{0, 0};
    alloc_valid = '0;
    alloc_thread = '0;
    alloc_kind = '0;
    lq_free = '0;
    sq_free = '0;
    dc_mshr_count = '0;
    mode = 0;
    repeat (3) @(posedge clk);

    // Readies low in reset.
    #1;
    if (alloc_ready !== 2'b00) begin
      $error("alloc_ready high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) mode = $urandom_range(0, 4);

      // Reset in mid-traffic, then traffic in the first cycle after it.
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        #1;
        if (alloc_ready !== 2'b00) begin
          $error("alloc_ready high in reset");
          errors++;
        end
        @(negedge clk);
        @(negedge clk);
        model_reset();
        rst_n = 1'b1;
        mode = 4;
      end

      drive_cycle();
      #1;
      check_and_update();
      @(negedge clk);
    end

    // Every edge must have been reached, or the run proves little.
    $display("cap %0d shared %0d miss %0d both %0d reserve %0d group %0d burst %0d",
             cover_cap_block, cover_shared_block, cover_miss_block, cover_both, cover_rsv_only,
             cover_full_group, cover_burst_free);
    $display("lanes of a thread not ready %0d, picks shifted by them %0d", cover_unready,
             cover_unready_shift);
    if (cover_cap_block == 0 || cover_shared_block == 0 || cover_miss_block == 0 ||
        cover_both == 0 || cover_rsv_only == 0 || cover_full_group == 0 || cover_burst_free == 0 ||
        cover_unready == 0 || cover_unready_shift == 0) begin
      $error("an edge case was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * (CYCLES + 100) * 2);
    $fatal(1, "watchdog expired");
  end

endmodule

module f_flush_isolation_lq #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,
    input logic flush_now,
    input logic flush_thread,
    input logic [1:0] kill_valid,
    input logic [3:0] alloc_valid,
    input logic [1:0] alloc_ready,
    input logic [2:0] pick_valid,
    input logic [8:0] pick_index,
    input logic [3:0] alloc_thread,
    input logic [11:0] alloc_kind,
    input logic [3:0] alloc_aq,
    input logic [31:0] alloc_rob,
    input logic [191:0] alloc_pc,
    input logic [3:0] alloc_sq_we,
    input logic [1:0] fence_busy,
    input logic ord_valid,
    input logic ord_thread,
    input logic [7:0] ord_rob,
    input logic [1:0] s2_valid,
    input logic [5:0] s2_lq,
    input logic [1:0] s2_epoch,
    input logic [1:0] s2_half,
    input logic [73:0] s2_word,
    input logic [15:0] s2_mask,
    input logic [95:0] s2_va,
    input logic [3:0] s2_size,
    input logic [1:0] s2_signed,
    input logic [1:0] s2_split,
    input logic [1:0] s3_flt_valid,
    input logic [5:0] s3_flt_lq,
    input logic [1:0] s3_flt_epoch,
    input logic [1:0] s3_flt_half,
    input logic [35:0] s3_flt_idx,
    input logic [1:0] s4_valid,
    input logic [5:0] s4_lq,
    input logic [1:0] s4_epoch,
    input logic [1:0] s4_half,
    input logic [1:0] s4_exec,
    input logic [1:0] s4_fwd_sq,
    input logic [15:0] s4_fwd_rob,
    input logic [1:0] s4_fwd_sb,
    input logic [1:0] park_valid,
    input logic [5:0] park_lq,
    input logic [1:0] park_epoch,
    input logic [5:0] park_reason,
    input logic [15:0] park_event,
    input logic wake_std_valid,
    input logic wake_std_thread,
    input logic [7:0] wake_std_rob,
    input logic wake_drain_valid,
    input logic wake_drain_thread,
    input logic [7:0] wake_drain_rob,
    input logic wake_fill_valid,
    input logic [3:0] wake_fill_mshr,
    input logic rei_ready,
    input logic [3:0] cmt_valid,
    input logic [3:0] cmt_thread,
    input logic [31:0] cmt_rob,
    input logic [11:0] cmt_kind,
    input logic [15:0] kill_rob,
    input logic [1:0] viol_kill,
    input logic [7:0] viol_rob,
    input logic flt_walk_ready,
    input logic scam_valid,
    input logic scam_thread,
    input logic [7:0] scam_rob,
    input logic [73:0] scam_word,
    input logic [15:0] scam_mask,
    input logic [7:0] lsnap_valid,
    input logic [7:0] lsnap_thread,
    input logic [3:0] lsnap_pipe_valid,
    input logic [11:0] lsnap_pipe_lq,
    input logic [3:0] lsnap_pipe_half,
    input logic lcam_valid,
    input logic [7:0] lcam_hot,
    input logic [33:0] lcam_line
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam N = LQ_ENTRIES;
  localparam IW = LK_LQ_IDX_W;
  localparam SLOTS = LK_LQ_CAP;
  localparam SLOT_W = $clog2(LK_LQ_CAP + 1);

  // FLUSH UNDER TEST
  // Both copies see the same inputs, except that in one cycle the first copy also takes a kill
  // of the flushed thread. The other thread's state is compared in the next cycle.
  wire rst_n;
  wire flush;
  wire check_q;
  wire other_q;

  f_flush_once u_once (
      .*,
      .check(check_q),
      .other(other_q)
  );

  wire [1:0] kill_a = kill_valid | (flush ? 2'b01 << flush_thread : 2'b00);
  wire [1:0] kill_b = kill_valid & ~(flush ? 2'b01 << flush_thread : 2'b00);

  // ALLOCATION
  // Picks are distinct entries that neither copy holds, taken in ordinal order.
  logic [4*IW-1:0] alloc_lq;
  logic [3*N-1:0] alloc_lq_pick;
  logic [2:0] alloc_lq_take;
  logic [3:0] alloc_lq_we;

  always_comb begin
    logic [1:0] ordinal;
    ordinal = 2'd0;
    alloc_lq = '0;
    alloc_lq_we = '0;
    alloc_lq_take = '0;
    for (int pick = 0; pick < 3; pick++)
    alloc_lq_pick[pick*N+:N] = pick_valid[pick] ? N'(1) << pick_index[pick*3+:IW] : '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_valid[lane] && alloc_kind[lane*3+:3] == LK_KIND_LOAD && ordinal != 2'd3) begin
        alloc_lq[lane*IW+:IW] = pick_index[ordinal*3+:IW];
        if (alloc_ready[alloc_thread[lane]]) begin
          alloc_lq_we[lane] = 1'b1;
          alloc_lq_take[ordinal] = 1'b1;
        end
        ordinal = ordinal + 2'd1;
      end
    end
  end


  // COPIES
  // The first copy takes the flush, the second does not.
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    lk_lq #(
        .LQ_ENTRIES  (LQ_ENTRIES),
        .SQ_ENTRIES  (SQ_ENTRIES),
        .FLT_COUNTERS(FLT_COUNTERS)
    ) u (
        .clk              (clk),
        .rst_n            (rst_n),
        .alloc_thread     (alloc_thread),
        .alloc_kind       (alloc_kind),
        .alloc_aq         (alloc_aq),
        .alloc_rob        (alloc_rob),
        .alloc_pc         (alloc_pc),
        .alloc_lq_we      (alloc_lq_we),
        .alloc_lq         (alloc_lq),
        .alloc_lq_pick    (alloc_lq_pick),
        .alloc_lq_take    (alloc_lq_take),
        .alloc_sq_we      (alloc_sq_we),
        .fence_busy       (fence_busy),
        .ord_valid        (ord_valid),
        .ord_thread       (ord_thread),
        .ord_rob          (ord_rob),
        .s2_valid         (s2_valid),
        .s2_lq            (s2_lq),
        .s2_epoch         (s2_epoch),
        .s2_half          (s2_half),
        .s2_word          (s2_word),
        .s2_mask          (s2_mask),
        .s2_va            (s2_va),
        .s2_size          (s2_size),
        .s2_signed        (s2_signed),
        .s2_split         (s2_split),
        .s3_flt_valid     (s3_flt_valid),
        .s3_flt_lq        (s3_flt_lq),
        .s3_flt_epoch     (s3_flt_epoch),
        .s3_flt_half      (s3_flt_half),
        .s3_flt_idx       (s3_flt_idx),
        .s4_valid         (s4_valid),
        .s4_lq            (s4_lq),
        .s4_epoch         (s4_epoch),
        .s4_half          (s4_half),
        .s4_exec          (s4_exec),
        .s4_fwd_sq        (s4_fwd_sq),
        .s4_fwd_rob       (s4_fwd_rob),
        .s4_fwd_sb        (s4_fwd_sb),
        .park_valid       (park_valid),
        .park_lq          (park_lq),
        .park_epoch       (park_epoch),
        .park_reason      (park_reason),
        .park_event       (park_event),
        .wake_std_valid   (wake_std_valid),
        .wake_std_thread  (wake_std_thread),
        .wake_std_rob     (wake_std_rob),
        .wake_drain_valid (wake_drain_valid),
        .wake_drain_thread(wake_drain_thread),
        .wake_drain_rob   (wake_drain_rob),
        .wake_fill_valid  (wake_fill_valid),
        .wake_fill_mshr   (wake_fill_mshr),
        .rei_valid        (),
        .rei_ready        (rei_ready),
        .rei_thread       (),
        .rei_lq           (),
        .rei_epoch        (),
        .rei_rob          (),
        .rei_va           (),
        .rei_size         (),
        .rei_signed       (),
        .rei_split        (),
        .cmt_valid        (cmt_valid),
        .cmt_thread       (cmt_thread),
        .cmt_rob          (cmt_rob),
        .cmt_kind         (cmt_kind),
        .kill_valid       (copy ? kill_b : kill_a),
        .kill_rob         (kill_rob[7:0]),
        .viol_kill        (viol_kill),
        .viol_rob         (viol_rob),
        .flt_walk_ready   (flt_walk_ready),
        .rm_thread        (),
        .rm_flt_valid     (),
        .rm_flt_idx       (),
        .lq_free          (),
        .lq_epoch         (),
        .lq_rob           (),
        .lq_flt_ins       (),
        .scam_valid       (scam_valid),
        .scam_thread      (scam_thread),
        .scam_rob         (scam_rob),
        .scam_word        (scam_word),
        .scam_mask        (scam_mask),
        .scam_hit         (),
        .scam_ld_rob      (),
        .scam_ld_pc       (),
        .lsnap_valid      (lsnap_valid),
        .lsnap_thread     (lsnap_thread),
        .lsnap_pipe_valid (lsnap_pipe_valid),
        .lsnap_pipe_lq    (lsnap_pipe_lq),
        .lsnap_pipe_half  (lsnap_pipe_half),
        .lcam_valid       (lcam_valid),
        .lcam_hot         (lcam_hot),
        .lcam_line        (lcam_line),
        .lcam_hit         (),
        .lcam_ld_rob      (),
        .lcam_ld_pc       ()
    );
  end
  // INPUT RULES
  // Lane limits, picks of entries the queue does not hold, no ring past its slots, and commits
  // that pop live heads older than the kill.
  logic [2:0] loads;
  logic [2:0] new_loads[2];
  logic [2:0] pops[2];
  logic [2:0] commit_loads;
  wire [N-1:0] held_a = g_copy[0].u.entry_live | g_copy[0].u.entry_removing | g_copy[0].u.lq_free;

  always_comb begin
    loads = '0;
    new_loads = '{3'd0, 3'd0};
    pops = '{3'd0, 3'd0};
    commit_loads = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (alloc_valid[lane] && alloc_kind[lane*3+:3] == LK_KIND_LOAD) loads = loads + 3'd1;
      if (alloc_lq_we[lane]) new_loads[alloc_thread[lane]] = new_loads[alloc_thread[lane]] + 3'd1;
      if (cmt_valid[lane] && cmt_kind[lane*3+:3] == LK_KIND_LOAD) begin
        commit_loads = commit_loads + 3'd1;
        pops[cmt_thread[lane]] = pops[cmt_thread[lane]] + 3'd1;
      end
    end
  end

  // SAME START
  // Both copies are one piece of hardware, so every register, reset or not, starts with the
  // same content in both. A register without reset that differed would let a load that was
  // parked before its address write re-issue a different stale VA, size or sign in each copy.
`define SAME(field) (g_copy[0].u.field == g_copy[1].u.field)
  logic [N-1:0] entry_alike;  // registers of an entry match
  logic queue_alike;

  for (genvar entry = 0; entry < N; entry++) begin : g_alike
    always_comb begin
      entry_alike[entry] = `SAME(u_entries.g_entry[entry].live_q) &&
          `SAME(u_entries.g_entry[entry].removing_q) && `SAME(u_entries.g_entry[entry].epoch_q) &&
          `SAME(u_entries.g_entry[entry].ordered_q) && `SAME(u_entries.g_entry[entry].split_q) &&
          `SAME(u_entries.g_entry[entry].parked_q) && `SAME(u_entries.g_entry[entry].woken_q) &&
          `SAME(u_entries.g_entry[entry].exec_q) && `SAME(u_entries.g_entry[entry].addressed_q) &&
          `SAME(u_entries.g_entry[entry].fwd_sq_q) && `SAME(u_entries.g_entry[entry].fwd_sb_q) &&
          `SAME(u_entries.g_entry[entry].flt_ins_q) && `SAME(u_entries.g_entry[entry].thread_q) &&
          `SAME(u_entries.g_entry[entry].rob_q) && `SAME(u_entries.g_entry[entry].pc_q) &&
          `SAME(u_entries.g_entry[entry].slot_q) && `SAME(u_entries.g_entry[entry].va_q) &&
          `SAME(u_entries.g_entry[entry].size_q) && `SAME(u_entries.g_entry[entry].signed_q) &&
          `SAME(u_entries.g_entry[entry].reason_q) && `SAME(u_entries.g_entry[entry].event_q) &&
          `SAME(u_age.row_q[entry]);
      for (int half = 0; half < 2; half++)
      entry_alike[entry] = entry_alike[entry] && `SAME(u_entries.g_entry[entry].word_q[half]) &&
          `SAME(u_entries.g_entry[entry].mask_q[half]) &&
          `SAME(u_entries.g_entry[entry].fwd_rob_q[half]) &&
          `SAME(u_entries.g_entry[entry].flt_idx_q[half]);
    end
  end

  always_comb begin
    queue_alike = `SAME(u_ring0.head_q) && `SAME(u_ring0.tail_q) && `SAME(u_ring0.count_q) &&
        `SAME(u_ring1.head_q) && `SAME(u_ring1.tail_q) && `SAME(u_ring1.count_q) &&
        `SAME(u_entries.wake_std_valid_q) && `SAME(u_entries.wake_std_thread_q) &&
        `SAME(u_entries.wake_std_rob_q) && `SAME(u_entries.wake_drain_valid_q) &&
        `SAME(u_entries.wake_drain_thread_q) && `SAME(u_entries.wake_drain_rob_q) &&
        `SAME(u_entries.wake_fill_valid_q) && `SAME(u_entries.wake_fill_mshr_q) &&
        `SAME(u_retire.rm_thread) && `SAME(u_retire.rm_flt_valid) &&
        `SAME(u_retire.rm_flt_idx) && `SAME(u_retire.lq_free) && `SAME(u_reissue.rei_valid) &&
        `SAME(u_reissue.rei_thread) && `SAME(u_reissue.rei_lq) && `SAME(u_reissue.rei_epoch) &&
        `SAME(u_reissue.rei_rob) && `SAME(u_reissue.rei_va) && `SAME(u_reissue.rei_size) &&
        `SAME(u_reissue.rei_signed) && `SAME(u_reissue.rei_split) && `SAME(u_scam.scam_hit) &&
        `SAME(u_scam.scam_ld_rob) && `SAME(u_scam.scam_ld_pc) &&
        `SAME(u_lcam.fresh_q) && `SAME(u_lcam.lcam_hit) &&
        `SAME(u_lcam.lcam_ld_rob) && `SAME(u_lcam.lcam_ld_pc);
    for (int slot = 0; slot < SLOTS; slot++)
    queue_alike = queue_alike && `SAME(u_ring0.slot_entry_q[slot]) &&
        `SAME(u_ring1.slot_entry_q[slot]);
    queue_alike = queue_alike && `SAME(u_entries.g_order[0].head_q) &&
        `SAME(u_entries.g_order[0].tail_q) && `SAME(u_entries.g_order[0].count_q) &&
        `SAME(u_entries.g_order[1].head_q) && `SAME(u_entries.g_order[1].tail_q) &&
        `SAME(u_entries.g_order[1].count_q);
    for (int slot = 0; slot < LK_SQ_CAP + 1; slot++)
    queue_alike = queue_alike && `SAME(u_entries.g_order[0].op_rob_q[slot]) &&
        `SAME(u_entries.g_order[1].op_rob_q[slot]);
    for (int slot = 0; slot < LK_PROBE_QUEUE; slot++)
    queue_alike = queue_alike && `SAME(u_lcam.read_q[slot]) && `SAME(u_lcam.unread_q[slot]) &&
        `SAME(u_lcam.ordered_q[slot]);

    if (!u_once.started) assume (&entry_alike && queue_alike);
  end
`undef SAME

  always_comb begin
    if (rst_n) begin
      assume (loads <= 3'd3 && commit_loads <= 3'd3);
      assume ((lcam_hot & (lcam_hot - 8'd1)) == '0);
      assume ((alloc_sq_we & (alloc_sq_we - 4'd1)) == '0 && (alloc_sq_we & ~alloc_valid) == '0);
      for (int lane = 0; lane < 4; lane++)
      assume (!alloc_sq_we[lane] || alloc_kind[lane*3+:3] != LK_KIND_LOAD);
      for (int pick = 0; pick < 3; pick++) begin
        assume (!alloc_lq_take[pick] || (pick_valid[pick] && !held_a[pick_index[pick*3+:IW]]));
        for (int other = 0; other < pick; other++)
        assume (!(pick_valid[pick] && pick_valid[other] &&
                  pick_index[pick*3+:3] == pick_index[other*3+:3]));
      end
      assume (g_copy[0].u.ring_count0 + new_loads[0] <= SLOTS && g_copy[0].u.ring_count1 + new_loads[1] <= SLOTS);
      assume (pops[0] <= g_copy[0].u.ring_count0 && pops[1] <= g_copy[0].u.ring_count1);
      for (int k = 0; k < 3; k++) begin
        if (k < pops[0]) assume (!g_copy[0].u.kill_mask[g_copy[0].u.head_entry0[k*IW+:IW]]);
        if (k < pops[1]) assume (!g_copy[0].u.kill_mask[g_copy[0].u.head_entry1[k*IW+:IW]]);
      end
    end
  end

  // OTHER THREAD COMPARED
  function automatic logic in_window(input logic [SLOT_W-1:0] head, input logic [SLOT_W-1:0] count,
                                     input int slot);
    logic [SLOT_W:0] offset;
    offset = slot >= head ? (SLOT_W + 1)'(slot - head) : (SLOT_W + 1)'(slot + SLOTS - head);
    in_window = offset < count;
  endfunction

  // Ordering lists hold the sizes' thread cap plus one slot.
  function automatic logic list_window(input int head, input int count, input int slot);
    int offset;
    offset = slot >= head ? slot - head : slot + LK_SQ_CAP + 1 - head;
    list_window = offset < count;
  endfunction

  wire [N-1:0] other_a = g_copy[0].u.entry_thread ^ {N{!other_q}};
  wire [N-1:0] other_b = g_copy[1].u.entry_thread ^ {N{!other_q}};
  wire [N-1:0] mine = (other_a & (g_copy[0].u.entry_live | g_copy[0].u.entry_removing)) |
      (other_b & (g_copy[1].u.entry_live | g_copy[1].u.entry_removing));
  logic [N-1:0] entry_same;
  logic [N-1:0] order_same;
  logic ring_same;
  logic list_same;
  logic reissue_same;
  logic [4:0] removal_same;

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    always_comb begin
      entry_same[entry] = g_copy[0].u.u_entries.g_entry[entry].live_q == g_copy[1].u.u_entries.g_entry[entry].live_q &&
          g_copy[0].u.u_entries.g_entry[entry].removing_q == g_copy[1].u.u_entries.g_entry[entry].removing_q &&
          g_copy[0].u.u_entries.g_entry[entry].epoch_q == g_copy[1].u.u_entries.g_entry[entry].epoch_q &&
          g_copy[0].u.u_entries.g_entry[entry].ordered_q == g_copy[1].u.u_entries.g_entry[entry].ordered_q &&
          g_copy[0].u.u_entries.g_entry[entry].parked_q == g_copy[1].u.u_entries.g_entry[entry].parked_q &&
          g_copy[0].u.u_entries.g_entry[entry].woken_q == g_copy[1].u.u_entries.g_entry[entry].woken_q &&
          g_copy[0].u.u_entries.g_entry[entry].exec_q == g_copy[1].u.u_entries.g_entry[entry].exec_q &&
          g_copy[0].u.u_entries.g_entry[entry].addressed_q == g_copy[1].u.u_entries.g_entry[entry].addressed_q &&
          g_copy[0].u.u_entries.g_entry[entry].fwd_sq_q == g_copy[1].u.u_entries.g_entry[entry].fwd_sq_q &&
          g_copy[0].u.u_entries.g_entry[entry].fwd_sb_q == g_copy[1].u.u_entries.g_entry[entry].fwd_sb_q &&
          g_copy[0].u.u_entries.g_entry[entry].flt_ins_q == g_copy[1].u.u_entries.g_entry[entry].flt_ins_q &&
          g_copy[0].u.u_entries.g_entry[entry].thread_q == g_copy[1].u.u_entries.g_entry[entry].thread_q &&
          g_copy[0].u.u_entries.g_entry[entry].rob_q == g_copy[1].u.u_entries.g_entry[entry].rob_q &&
          g_copy[0].u.u_entries.g_entry[entry].pc_q == g_copy[1].u.u_entries.g_entry[entry].pc_q &&
          g_copy[0].u.u_entries.g_entry[entry].slot_q == g_copy[1].u.u_entries.g_entry[entry].slot_q &&
          g_copy[0].u.lq_free[entry] == g_copy[1].u.lq_free[entry];

      // Fields that allocation leaves alone are compared once their own write has come.
      if (g_copy[0].u.u_entries.g_entry[entry].addressed_q[0])
        entry_same[entry] = entry_same[entry] &&
            g_copy[0].u.u_entries.g_entry[entry].split_q == g_copy[1].u.u_entries.g_entry[entry].split_q &&
            g_copy[0].u.u_entries.g_entry[entry].va_q == g_copy[1].u.u_entries.g_entry[entry].va_q &&
            g_copy[0].u.u_entries.g_entry[entry].size_q == g_copy[1].u.u_entries.g_entry[entry].size_q &&
            g_copy[0].u.u_entries.g_entry[entry].signed_q == g_copy[1].u.u_entries.g_entry[entry].signed_q;
      if (g_copy[0].u.u_entries.g_entry[entry].parked_q)
        entry_same[entry] = entry_same[entry] &&
            g_copy[0].u.u_entries.g_entry[entry].reason_q == g_copy[1].u.u_entries.g_entry[entry].reason_q &&
            g_copy[0].u.u_entries.g_entry[entry].event_q == g_copy[1].u.u_entries.g_entry[entry].event_q;
      for (int half = 0; half < 2; half++) begin
        if (g_copy[0].u.u_entries.g_entry[entry].addressed_q[half])
          entry_same[entry] = entry_same[entry] &&
              g_copy[0].u.u_entries.g_entry[entry].word_q[half] ==
              g_copy[1].u.u_entries.g_entry[entry].word_q[half] &&
              g_copy[0].u.u_entries.g_entry[entry].mask_q[half] ==
              g_copy[1].u.u_entries.g_entry[entry].mask_q[half];
        if (g_copy[0].u.u_entries.g_entry[entry].fwd_sq_q[half])
          entry_same[entry] = entry_same[entry] &&
              g_copy[0].u.u_entries.g_entry[entry].fwd_rob_q[half] ==
              g_copy[1].u.u_entries.g_entry[entry].fwd_rob_q[half];
        if (g_copy[0].u.u_entries.g_entry[entry].flt_ins_q[half])
          entry_same[entry] = entry_same[entry] &&
              g_copy[0].u.u_entries.g_entry[entry].flt_idx_q[half] ==
              g_copy[1].u.u_entries.g_entry[entry].flt_idx_q[half];
      end

      // Age order among the other thread's entries
      order_same[entry] = 1'b1;
      for (int other = 0; other < N; other++)
      if (mine[entry] && mine[other])
        order_same[entry] = order_same[entry] &&
            g_copy[0].u.older[entry*N+other] == g_copy[1].u.older[entry*N+other];
    end
  end

  // Ring, ordering list and re-issue register of the other thread
  always_comb begin
    if (other_q) begin
      ring_same = g_copy[0].u.u_ring1.head_q == g_copy[1].u.u_ring1.head_q &&
          g_copy[0].u.u_ring1.tail_q == g_copy[1].u.u_ring1.tail_q && g_copy[0].u.u_ring1.count_q == g_copy[1].u.u_ring1.count_q;
      for (int slot = 0; slot < SLOTS; slot++)
      if (in_window(g_copy[0].u.u_ring1.head_q, g_copy[0].u.u_ring1.count_q, slot))
        ring_same = ring_same && g_copy[0].u.u_ring1.slot_entry_q[slot] == g_copy[1].u.u_ring1.slot_entry_q[slot];
      list_same = g_copy[0].u.u_entries.g_order[1].count_q == g_copy[1].u.u_entries.g_order[1].count_q &&
          g_copy[0].u.u_entries.g_order[1].head_q == g_copy[1].u.u_entries.g_order[1].head_q;
      for (int slot = 0; slot < LK_SQ_CAP + 1; slot++)
      if (list_window(g_copy[0].u.u_entries.g_order[1].head_q, g_copy[0].u.u_entries.g_order[1].count_q, slot))
        list_same = list_same &&
            g_copy[0].u.u_entries.g_order[1].op_rob_q[slot] == g_copy[1].u.u_entries.g_order[1].op_rob_q[slot];
    end else begin
      ring_same = g_copy[0].u.u_ring0.head_q == g_copy[1].u.u_ring0.head_q &&
          g_copy[0].u.u_ring0.tail_q == g_copy[1].u.u_ring0.tail_q && g_copy[0].u.u_ring0.count_q == g_copy[1].u.u_ring0.count_q;
      for (int slot = 0; slot < SLOTS; slot++)
      if (in_window(g_copy[0].u.u_ring0.head_q, g_copy[0].u.u_ring0.count_q, slot))
        ring_same = ring_same && g_copy[0].u.u_ring0.slot_entry_q[slot] == g_copy[1].u.u_ring0.slot_entry_q[slot];
      list_same = g_copy[0].u.u_entries.g_order[0].count_q == g_copy[1].u.u_entries.g_order[0].count_q &&
          g_copy[0].u.u_entries.g_order[0].head_q == g_copy[1].u.u_entries.g_order[0].head_q;
      for (int slot = 0; slot < LK_SQ_CAP + 1; slot++)
      if (list_window(g_copy[0].u.u_entries.g_order[0].head_q, g_copy[0].u.u_entries.g_order[0].count_q, slot))
        list_same = list_same &&
            g_copy[0].u.u_entries.g_order[0].op_rob_q[slot] == g_copy[1].u.u_entries.g_order[0].op_rob_q[slot];
    end

    reissue_same = !((g_copy[0].u.rei_valid && g_copy[0].u.rei_thread == other_q) ||
                     (g_copy[1].u.rei_valid && g_copy[1].u.rei_thread == other_q)) ||
        (g_copy[0].u.rei_valid == g_copy[1].u.rei_valid && g_copy[0].u.rei_thread == g_copy[1].u.rei_thread &&
         g_copy[0].u.rei_lq == g_copy[1].u.rei_lq && g_copy[0].u.rei_epoch == g_copy[1].u.rei_epoch &&
         g_copy[0].u.rei_rob == g_copy[1].u.rei_rob && g_copy[0].u.rei_va == g_copy[1].u.rei_va && g_copy[0].u.rei_size == g_copy[1].u.rei_size &&
         g_copy[0].u.rei_signed == g_copy[1].u.rei_signed && g_copy[0].u.rei_split == g_copy[1].u.rei_split);

    for (int lane = 0; lane < 5; lane++)
    removal_same[lane] = !((|g_copy[0].u.rm_flt_valid[lane*2+:2] && g_copy[0].u.rm_thread[lane] == other_q) ||
                           (|g_copy[1].u.rm_flt_valid[lane*2+:2] && g_copy[1].u.rm_thread[lane] == other_q)) ||
        (g_copy[0].u.rm_thread[lane] == g_copy[1].u.rm_thread[lane] &&
         g_copy[0].u.rm_flt_valid[lane*2+:2] == g_copy[1].u.rm_flt_valid[lane*2+:2] &&
         (!g_copy[0].u.rm_flt_valid[lane*2] || g_copy[0].u.rm_flt_idx[lane*36+:18] == g_copy[1].u.rm_flt_idx[lane*36+:18]) &&
         (!g_copy[0].u.rm_flt_valid[lane*2+1] ||
          g_copy[0].u.rm_flt_idx[lane*36+18+:18] == g_copy[1].u.rm_flt_idx[lane*36+18+:18]));

    if (check_q && rst_n)
      assert (&(entry_same | ~mine) && &order_same && ring_same && list_same && reissue_same &&
              &removal_same);
  end

endmodule

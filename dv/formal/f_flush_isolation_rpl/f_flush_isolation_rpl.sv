module f_flush_isolation_rpl #(
    parameter LQ_ENTRIES   = 8,
    parameter SQ_ENTRIES   = 6,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic reset_request,
    input logic flush_now,
    input logic flush_valid,
    input logic [15:0] rob_base,
    input logic [1:0] thr_active,
    input logic [1:0] ins_valid_s4,
    input logic [1:0] ins_thread_s4,
    input logic [15:0] ins_rob_s4,
    input logic [5:0] ins_lq_s4,
    input logic [1:0] ins_epoch_s4,
    input logic [5:0] ins_reason_s4,
    input logic [15:0] ins_event_s4,
    input logic [95:0] ins_va_s4,
    input logic [3:0] ins_size_s4,
    input logic [1:0] ins_signed_s4,
    input logic [1:0] ins_split_s4,
    input logic [1:0] tlb_walk_done,
    input logic [1:0] dc_mshr_free,
    input logic [7:0] dc_mshr_count,
    input logic sq_wake_std_valid,
    input logic sq_wake_std_thread,
    input logic [7:0] sq_wake_std_rob,
    input logic sq_wake_drain_valid,
    input logic sq_wake_drain_thread,
    input logic [7:0] sq_wake_drain_rob,
    input logic [7:0] dis_probe_done,
    input logic [7:0] lq_epoch,
    input logic [1:0] agu_rei_ready,
    input logic flush_thread,
    input logic [7:0] flush_rob,
    input logic dis_viol_valid,
    input logic dis_viol_thread,
    input logic [7:0] dis_viol_rob,
    input logic [47:0] dis_viol_pc
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  `include "lk_rob_age.vh"

  localparam N = LK_RPL_ENTRIES;
  localparam IW = LK_LQ_IDX_W;

  // FLUSH UNDER TEST
  // Both copies see the same inputs, except that in one cycle only the first copy takes the
  // core flush. The other thread's kill is compared in that cycle and its replay state in the
  // next.
  wire rst_n;
  wire flush;
  wire check_q;
  wire other_q;

  f_flush_once u_once (
      .*,
      .check(check_q),
      .other(other_q)
  );

  wire flush_a = flush_valid || flush;
  wire flush_b = flush_valid && !flush;

  // COPIES
  // The first copy takes the flush, the second does not.
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    lk_rpl #(
        .LQ_ENTRIES  (LQ_ENTRIES),
        .SQ_ENTRIES  (SQ_ENTRIES),
        .FLT_COUNTERS(FLT_COUNTERS)
    ) u (
        .clk                 (clk),
        .rst_n               (rst_n),
        .thr_active          (thr_active),
        .ins_valid_s4        (ins_valid_s4),
        .ins_thread_s4       (ins_thread_s4),
        .ins_rob_s4          (ins_rob_s4),
        .ins_lq_s4           (ins_lq_s4),
        .ins_epoch_s4        (ins_epoch_s4),
        .ins_reason_s4       (ins_reason_s4),
        .ins_event_s4        (ins_event_s4),
        .ins_va_s4           (ins_va_s4),
        .ins_size_s4         (ins_size_s4),
        .ins_signed_s4       (ins_signed_s4),
        .ins_split_s4        (ins_split_s4),
        .rpl_park_valid      (),
        .rpl_park_lq         (),
        .rpl_park_epoch      (),
        .rpl_park_reason     (),
        .rpl_park_event      (),
        .tlb_walk_done       (tlb_walk_done),
        .dc_mshr_free        (dc_mshr_free),
        .dc_mshr_count       (dc_mshr_count),
        .sq_wake_std_valid   (sq_wake_std_valid),
        .sq_wake_std_thread  (sq_wake_std_thread),
        .sq_wake_std_rob     (sq_wake_std_rob),
        .sq_wake_drain_valid (sq_wake_drain_valid),
        .sq_wake_drain_thread(sq_wake_drain_thread),
        .sq_wake_drain_rob   (sq_wake_drain_rob),
        .dis_probe_done      (dis_probe_done),
        .lq_epoch            (lq_epoch),
        .rpl_rei_valid       (),
        .rpl_rei_thread      (),
        .rpl_rei_rob         (),
        .rpl_rei_lq          (),
        .rpl_rei_epoch       (),
        .rpl_rei_va          (),
        .rpl_rei_size        (),
        .rpl_rei_signed      (),
        .rpl_rei_split       (),
        .agu_rei_ready       (agu_rei_ready),
        .rpl_credit          (),
        .flush_valid         (copy ? flush_b : flush_a),
        .flush_thread        (flush_thread),
        .flush_rob           (flush_rob),
        .dis_viol_valid      (dis_viol_valid),
        .dis_viol_thread     (dis_viol_thread),
        .dis_viol_rob        (dis_viol_rob),
        .dis_viol_pc         (dis_viol_pc),
        .kill_valid          (),
        .kill_rob            (),
        .viol_valid          (),
        .viol_thread         (),
        .viol_rob            (),
        .viol_pc             ()
    );
  end

  // INPUT RULES
  // The loads of a thread lie within 128 ROB ids, here of a base fixed at the start, and a load
  // sits in the queue once, so every two loads of a thread are ordered by ROB id.
  logic [15:0] base_q;
  always_ff @(posedge clk) if (!u_once.started) base_q <= rob_base;

  always_comb begin
    if (rst_n) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (ins_valid_s4[pipe]) begin
          assume (8'(ins_rob_s4[pipe*8+:8] - base_q[ins_thread_s4[pipe]*8+:8]) < 8'd128);
          for (int entry = 0; entry < N; entry++)
          assume (!(g_copy[0].u.entry_valid[entry] &&
                    g_copy[0].u.entry_thread[entry] == ins_thread_s4[pipe] &&
                    g_copy[0].u.entry_rob[entry*8+:8] == ins_rob_s4[pipe*8+:8]));
        end
      end
      assume (!(ins_valid_s4 == 2'b11 && ins_thread_s4[0] == ins_thread_s4[1] &&
                ins_rob_s4[7:0] == ins_rob_s4[15:8]));
    end
  end

  // COPIES IN STEP
  // Both copies are one piece of hardware until the flush, so every register, reset or not,
  // starts with the same content in both. They take the same inputs up to the flush, and the
  // compare below holds through the flush cycle, which lets induction start from any such
  // cycle.
`define SAME(field) (g_copy[0].u.field == g_copy[1].u.field)
  wire copies_alike = `SAME(u_entries.entry_valid) && `SAME(u_entries.entry_woken) &&
      `SAME(u_entries.entry_thread) && `SAME(u_entries.entry_rob) && `SAME(u_entries.entry_lq) &&
      `SAME(u_entries.entry_epoch) && `SAME(u_entries.entry_reason) &&
      `SAME(u_entries.entry_va) && `SAME(u_entries.entry_size) &&
      `SAME(u_entries.entry_signed) && `SAME(u_entries.entry_split) &&
      `SAME(u_entries.entry_issuing) && `SAME(u_entries.entry_event) &&
      `SAME(u_entries.older) && `SAME(u_entries.walk_done_q) && `SAME(u_entries.mshr_free_q) &&
      `SAME(u_entries.std_valid_q) && `SAME(u_entries.std_thread_q) &&
      `SAME(u_entries.std_rob_q) && `SAME(u_entries.drain_valid_q) &&
      `SAME(u_entries.drain_thread_q) && `SAME(u_entries.drain_rob_q) &&
      `SAME(u_entries.probe_done_q) && `SAME(u_entries.waits_full_q) &&
      `SAME(u_entries.waits_near_q) && `SAME(u_issue.rpl_rei_valid) &&
      `SAME(u_issue.rpl_rei_thread) && `SAME(u_issue.rpl_rei_rob) && `SAME(u_issue.rpl_rei_lq) &&
      `SAME(u_issue.rpl_rei_epoch) && `SAME(u_issue.rpl_rei_va) &&
      `SAME(u_issue.rpl_rei_size) && `SAME(u_issue.rpl_rei_signed) &&
      `SAME(u_issue.rpl_rei_split) && `SAME(u_issue.rei_entry) && `SAME(u_issue.rr_q) &&
      `SAME(u_credit.rpl_credit) && `SAME(u_credit.over_cap) &&
      `SAME(u_credit.take_history_q) && `SAME(u_credit.split_history_q) &&
      `SAME(u_credit.wide_q);
`undef SAME

  // The entries of a thread lie in its ROB window with distinct ids, and the age matrix orders
  // them by id, which leaves one oldest entry per thread.
  logic [N-1:0] age_by_rob;

  always_comb begin
    for (int entry = 0; entry < N; entry++) begin
      logic [7:0] rob;
      logic thread;
      rob = g_copy[0].u.entry_rob[entry*8+:8];
      thread = g_copy[0].u.entry_thread[entry];
      age_by_rob[entry] = !g_copy[0].u.entry_valid[entry] ||
          8'(rob - base_q[thread*8+:8]) < 8'd128;
      for (int other = 0; other < N; other++) begin
        logic [7:0] other_rob;
        other_rob = g_copy[0].u.entry_rob[other*8+:8];
        if (other != entry && g_copy[0].u.entry_valid[entry] && g_copy[0].u.entry_valid[other] &&
            g_copy[0].u.entry_thread[other] == thread)
          age_by_rob[entry] = age_by_rob[entry] && rob != other_rob &&
              g_copy[0].u.u_entries.older[entry*N+other] == lk_rob_older(other_rob, rob);
      end
    end
  end

  // A re-issue register names a live entry of its own thread that is marked issuing, and the
  // two registers name different entries.
  logic [1:0] registers_live;

  always_comb begin
    for (int pipe = 0; pipe < 2; pipe++) begin
      logic [LK_RPL_IDX_W-1:0] entry;
      entry = g_copy[0].u.u_issue.rei_entry[pipe*LK_RPL_IDX_W+:LK_RPL_IDX_W];
      registers_live[pipe] = !g_copy[0].u.rpl_rei_valid[pipe] ||
          (g_copy[0].u.entry_valid[entry] &&
           g_copy[0].u.entry_thread[entry] == g_copy[0].u.rpl_rei_thread[pipe] &&
           g_copy[0].u.entry_rob[entry*8+:8] == g_copy[0].u.rpl_rei_rob[pipe*8+:8] &&
           g_copy[0].u.entry_epoch[entry] == g_copy[0].u.rpl_rei_epoch[pipe] &&
           g_copy[0].u.u_entries.entry_issuing[entry]);
    end
    if (g_copy[0].u.rpl_rei_valid == 2'b11)
      registers_live[1] = registers_live[1] &&
          g_copy[0].u.u_issue.rei_entry[0+:LK_RPL_IDX_W] !=
          g_copy[0].u.u_issue.rei_entry[LK_RPL_IDX_W+:LK_RPL_IDX_W];
    if (!u_once.started) assume (copies_alike);
    if (!u_once.flushed_q) assert (copies_alike);
    if (rst_n) assert (&registers_live && &age_by_rob);
  end

  // OTHER THREAD COMPARED
  // The credits are left out, because they count the sibling's entries against the shared
  // cap by design.
  wire other_now = !flush_thread;
  logic kill_same;
  logic [N-1:0] entry_same;
  logic [N-1:0] mine;
  logic [1:0] reissue_same;

  always_comb begin
    kill_same = g_copy[0].u.kill_valid[other_now] == g_copy[1].u.kill_valid[other_now] &&
        (!g_copy[0].u.kill_valid[other_now] ||
         g_copy[0].u.kill_rob[other_now*8+:8] == g_copy[1].u.kill_rob[other_now*8+:8]) &&
        (!((g_copy[0].u.viol_valid && g_copy[0].u.viol_thread == other_now) ||
           (g_copy[1].u.viol_valid && g_copy[1].u.viol_thread == other_now)) ||
         (g_copy[0].u.viol_valid == g_copy[1].u.viol_valid && g_copy[0].u.viol_thread == g_copy[1].u.viol_thread &&
          g_copy[0].u.viol_rob == g_copy[1].u.viol_rob && g_copy[0].u.viol_pc == g_copy[1].u.viol_pc));

    for (int entry = 0; entry < N; entry++) begin
      mine[entry] = (g_copy[0].u.entry_valid[entry] && g_copy[0].u.entry_thread[entry] == other_q) ||
          (g_copy[1].u.entry_valid[entry] && g_copy[1].u.entry_thread[entry] == other_q);
      entry_same[entry] = g_copy[0].u.entry_valid[entry] == g_copy[1].u.entry_valid[entry] &&
          g_copy[0].u.u_entries.entry_woken[entry] == g_copy[1].u.u_entries.entry_woken[entry] &&
          g_copy[0].u.entry_thread[entry] == g_copy[1].u.entry_thread[entry] &&
          g_copy[0].u.entry_rob[entry*8+:8] == g_copy[1].u.entry_rob[entry*8+:8] &&
          g_copy[0].u.u_entries.entry_lq[entry*IW+:IW] == g_copy[1].u.u_entries.entry_lq[entry*IW+:IW] &&
          g_copy[0].u.entry_epoch[entry] == g_copy[1].u.entry_epoch[entry] &&
          g_copy[0].u.entry_reason[entry*3+:3] == g_copy[1].u.entry_reason[entry*3+:3] &&
          g_copy[0].u.u_entries.entry_va[entry*LK_VA_W+:LK_VA_W] ==
          g_copy[1].u.u_entries.entry_va[entry*LK_VA_W+:LK_VA_W] &&
          g_copy[0].u.u_entries.entry_size[entry*2+:2] == g_copy[1].u.u_entries.entry_size[entry*2+:2] &&
          g_copy[0].u.u_entries.entry_signed[entry] == g_copy[1].u.u_entries.entry_signed[entry] &&
          g_copy[0].u.u_entries.entry_split[entry] == g_copy[1].u.u_entries.entry_split[entry] &&
          g_copy[0].u.u_entries.entry_issuing[entry] == g_copy[1].u.u_entries.entry_issuing[entry] &&
          g_copy[0].u.u_entries.entry_event[entry*8+:8] == g_copy[1].u.u_entries.entry_event[entry*8+:8];
    end

    for (int pipe = 0; pipe < 2; pipe++)
    reissue_same[pipe] = !((g_copy[0].u.rpl_rei_valid[pipe] && g_copy[0].u.rpl_rei_thread[pipe] == other_q) ||
                           (g_copy[1].u.rpl_rei_valid[pipe] && g_copy[1].u.rpl_rei_thread[pipe] == other_q)) ||
        (g_copy[0].u.rpl_rei_valid[pipe] == g_copy[1].u.rpl_rei_valid[pipe] &&
         g_copy[0].u.rpl_rei_thread[pipe] == g_copy[1].u.rpl_rei_thread[pipe] &&
         g_copy[0].u.rpl_rei_rob[pipe*8+:8] == g_copy[1].u.rpl_rei_rob[pipe*8+:8] &&
         g_copy[0].u.rpl_rei_lq[pipe*IW+:IW] == g_copy[1].u.rpl_rei_lq[pipe*IW+:IW] &&
         g_copy[0].u.rpl_rei_epoch[pipe] == g_copy[1].u.rpl_rei_epoch[pipe] &&
         g_copy[0].u.rpl_rei_va[pipe*LK_VA_W+:LK_VA_W] == g_copy[1].u.rpl_rei_va[pipe*LK_VA_W+:LK_VA_W] &&
         g_copy[0].u.rpl_rei_size[pipe*2+:2] == g_copy[1].u.rpl_rei_size[pipe*2+:2] &&
         g_copy[0].u.rpl_rei_signed[pipe] == g_copy[1].u.rpl_rei_signed[pipe] &&
         g_copy[0].u.rpl_rei_split[pipe] == g_copy[1].u.rpl_rei_split[pipe]);

    if (flush) assert (kill_same);
    if (check_q && rst_n) assert (&(entry_same | ~mine) && &reissue_same);
  end

endmodule

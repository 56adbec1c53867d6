// Bound checker of the store buffer.
module lk_sb_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic sq_rel_valid,
    input logic sq_rel_thread,
    input logic [1:0] sq_rel_ready,
    input logic [1:0] sq_rel_pair_ready,
    input logic [36:0] sq_rel_word0,
    input logic [36:0] sq_rel_word1,
    input logic [7:0] sq_rel_mask1,
    input logic [15:0] ent_valid,
    input logic [15:0] ent_thread,
    input logic [16*34-1:0] ent_line,
    input logic [16*2-1:0] ent_epoch,
    input logic [15:0] ent_open,
    input logic [16*3-1:0] ent_state,
    input logic [15:0] ent_atomic,
    input logic [15:0] ent_inflight,
    input logic update_a,
    input logic update_b,
    input logic [33:0] line_a,
    input logic [33:0] line_b,
    input logic [15:0] early_hit_a,
    input logic [15:0] early_hit_b,
    input logic [15:0] merge_a,
    input logic [15:0] merge_b,
    input logic [16*16-1:0] older,
    input logic [15:0] pick,
    input logic sb_dc_lock_valid,
    input logic dc_sb_lock_ready,
    input logic [3:0] sb_dc_lock_entry,
    input logic [33:0] sb_dc_lock_line,
    input logic [7:0] sb_dc_lock_rd_banks,
    input logic dc_sb_lock_rsp_valid,
    input logic [3:0] dc_sb_lock_rsp_entry,
    input logic [1:0] dc_sb_lock_rsp_status,
    input logic sb_dc_wr_valid,
    input logic dc_sb_wr_ready,
    input logic [3:0] sb_dc_wr_entry,
    input logic [33:0] sb_dc_wr_line,
    input logic [7:0] sb_dc_wr_banks,
    input logic [63:0] sb_dc_wr_mask,
    input logic dc_sb_wr_done_valid,
    input logic [3:0] dc_sb_wr_done_entry,
    input logic sb_own_valid,
    input logic [1:0] dc_sb_own_ready,
    input logic sb_own_thread,
    input logic [1:0] own_pend_valid,
    input logic [1:0] writes_out,
    input logic amo_load,
    input logic [3:0] amo_entry,
    input logic [1:0] sb_dc_hold_valid,
    input logic [2*34-1:0] sb_dc_hold_line,
    input logic ord_valid,
    input logic sb_drain_valid,
    input logic ord_thread,
    input logic ord_performed_valid,
    input logic ord_performed_thread,
    input logic [15:0] dis_probe_busy,
    input logic [7:0] dis_probe_done,
    input logic [1:0] fence_pending
);

  localparam int B = 16;
  localparam int THREAD_MAX = 12;
  localparam int HOLD_MAX = 64;
  localparam logic [2:0] LOCKREQ = 3'd1;
  localparam logic [2:0] WRREADY = 3'd5;
  localparam logic [2:0] WRWAIT = 3'd6;
  localparam logic [2:0] AMOEXEC = 3'd7;

  function automatic logic [33:0] line_of(int e);
    return ent_line[e*34+:34];
  endfunction

  // PER-THREAD CAP
  function automatic int count_of(int t);
    int n = 0;
    for (int e = 0; e < B; e++) if (ent_valid[e] && ent_thread[e] == t) n++;
    return n;
  endfunction

  thread_cap0 :
  assert property (@(posedge clk) disable iff (!rst_n) count_of(0) <= THREAD_MAX);
  thread_cap1 :
  assert property (@(posedge clk) disable iff (!rst_n) count_of(1) <= THREAD_MAX);

  // RELEASE READIES
  // The pair ready implies the ready, and a store across two lines comes only with it.
  logic two_lines;
  always_comb two_lines = sq_rel_mask1 != '0 && sq_rel_word1[36:3] != sq_rel_word0[36:3];

  pair_within_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (sq_rel_pair_ready & ~sq_rel_ready) == '0);
  split_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_rel_valid && sq_rel_ready[sq_rel_thread] && two_lines |-> sq_rel_pair_ready[sq_rel_thread]);

  // EARLY LINE COMPARES
  // The release compares the incoming lines a cycle ahead. They must match a direct compare
  // whenever the release register updates that line. The second line is only defined for a
  // store across two lines.
  for (genvar e = 0; e < B; e++) begin : g_early
    early_hit_a_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_a |-> early_hit_a[e] == (ent_valid[e] && line_of(e) == line_a));
    early_hit_b_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_b |-> early_hit_b[e] == (ent_valid[e] && line_of(e) == line_b));
  end

  // ONE OPEN ENTRY PER THREAD, LINE AND EPOCH
  for (genvar e = 0; e < B; e++) begin : g_pair
    for (genvar f = e + 1; f < B; f++) begin : g_other
      one_open :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(ent_valid[e] && ent_valid[f] && ent_open[e] && ent_open[f] &&
            ent_thread[e] == ent_thread[f] && line_of(
          e
      ) == line_of(
          f
      ) && ent_epoch[e*2+:2] == ent_epoch[f*2+:2]));
    end
  end

  // DRAIN CONDITIONS
  // Lines are compared here directly rather than through the line matrix of the design.
  for (genvar e = 0; e < B; e++) begin : g_pick
    logic [B-1:0] older_same_thread;
    logic [B-1:0] blocking;
    logic [B-1:0] line_busy;
    for (genvar f = 0; f < B; f++) begin : g_cmp
      assign older_same_thread[f] = ent_valid[f] && older[e*B+f] && ent_thread[f] == ent_thread[e];
      assign blocking[f] = older_same_thread[f] && (ent_atomic[e] || line_of(
          f
      ) == line_of(
          e
      ) || ent_epoch[f*2+:2] != ent_epoch[e*2+:2]);
      assign line_busy[f] = (f != e) && ent_inflight[f] && line_of(f) == line_of(e);
    end

    drain_order :
    assert property (@(posedge clk) disable iff (!rst_n) pick[e] |-> blocking == '0);
    one_lock_per_line :
    assert property (@(posedge clk) disable iff (!rst_n) pick[e] |-> line_busy == '0);
  end

  // LOCKS
  // An entry is locked from a GRANT of its own request until its write is done.
  logic [B-1:0] requested_q;
  logic [B-1:0] locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '0;
      locked_q <= '0;
    end else begin
      if (sb_dc_lock_valid && dc_sb_lock_ready) requested_q[sb_dc_lock_entry] <= 1'b1;
      if (dc_sb_lock_rsp_valid) begin
        requested_q[dc_sb_lock_rsp_entry] <= 1'b0;
        if (dc_sb_lock_rsp_status == 2'd0) locked_q[dc_sb_lock_rsp_entry] <= 1'b1;
      end
      if (dc_sb_wr_done_valid) locked_q[dc_sb_wr_done_entry] <= 1'b0;
    end
  end

  write_under_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_wr_valid |-> locked_q[sb_dc_wr_entry] && line_of(
      sb_dc_wr_entry
  ) == sb_dc_wr_line);
  lock_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_lock_valid |-> !locked_q[sb_dc_lock_entry]);
  lock_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_sb_lock_rsp_valid |-> requested_q[dc_sb_lock_rsp_entry]);
  write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_wr_valid |-> (sb_dc_wr_banks == {|sb_dc_wr_mask[63:56], |sb_dc_wr_mask[55:48],
                                             |sb_dc_wr_mask[47:40], |sb_dc_wr_mask[39:32],
                                             |sb_dc_wr_mask[31:24], |sb_dc_wr_mask[23:16],
                                             |sb_dc_wr_mask[15:8], |sb_dc_wr_mask[7:0]}));

  // MERGES INTO LOCKED ENTRIES
  // Every written doubleword is either whole in the mask or was read under the lock, and
  // no merge reaches an entry once its write has been loaded.
  logic [7:0] read_q[B];
  logic [7:0] wr_whole;

  always_ff @(posedge clk) begin
    if (sb_dc_lock_valid && dc_sb_lock_ready) read_q[sb_dc_lock_entry] <= sb_dc_lock_rd_banks;
  end

  always_comb begin
    for (int k = 0; k < 8; k++) wr_whole[k] = &sb_dc_wr_mask[8*k+:8];
  end

  write_known_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_wr_valid |-> (sb_dc_wr_banks & ~wr_whole & ~read_q[sb_dc_wr_entry]) == '0);

  for (genvar e = 0; e < B; e++) begin : g_merge
    no_merge_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_a[e] || merge_b[e] |=> !(ent_valid[e] && ent_state[e*3+:3] == WRWAIT));
  end

  // No write reaches a line that the last answer called leaving, because only GRANT locks.
  for (genvar e = 0; e < B; e++) begin : g_leave
    no_write_after_leaving :
    assert property (@(posedge clk) disable iff (!rst_n)
        dc_sb_lock_rsp_valid && dc_sb_lock_rsp_entry == e && dc_sb_lock_rsp_status == 2'd2 |=>
        !locked_q[e]);
  end

  // The drain counts its writes in flight rather than its WRWAIT entries.
  logic [B-1:0] wr_waiting;
  always_comb begin
    for (int e = 0; e < B; e++) wr_waiting[e] = ent_valid[e] && ent_state[e*3+:3] == WRWAIT;
  end

  write_count :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out == $countones(wr_waiting));

  // The atomic unit reads its op fields from the entry before the lock answer can come.
  atomic_fields_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_load |-> !(dc_sb_lock_rsp_valid && dc_sb_lock_rsp_entry == amo_entry));

  one_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {ent_valid[15] && ent_state[45+:3] == AMOEXEC, ent_valid[14] && ent_state[42+:3] == AMOEXEC,
                  ent_valid[13] && ent_state[39+:3] == AMOEXEC, ent_valid[12] && ent_state[36+:3] == AMOEXEC,
                  ent_valid[11] && ent_state[33+:3] == AMOEXEC, ent_valid[10] && ent_state[30+:3] == AMOEXEC,
                  ent_valid[9] && ent_state[27+:3] == AMOEXEC, ent_valid[8] && ent_state[24+:3] == AMOEXEC,
                  ent_valid[7] && ent_state[21+:3] == AMOEXEC, ent_valid[6] && ent_state[18+:3] == AMOEXEC,
                  ent_valid[5] && ent_state[15+:3] == AMOEXEC, ent_valid[4] && ent_state[12+:3] == AMOEXEC,
                  ent_valid[3] && ent_state[9+:3] == AMOEXEC, ent_valid[2] && ent_state[6+:3] == AMOEXEC,
                  ent_valid[1] && ent_state[3+:3] == AMOEXEC, ent_valid[0] && ent_state[0+:3] == AMOEXEC}
  ) <= 1);

  // HANDSHAKES
  lock_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_lock_valid && !dc_sb_lock_ready |=>
      sb_dc_lock_valid && $stable(
      sb_dc_lock_entry
  ) && $stable(
      sb_dc_lock_line
  ) && $stable(
      sb_dc_lock_rd_banks
  ));
  write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_dc_wr_valid && !dc_sb_wr_ready |=>
      sb_dc_wr_valid && $stable(
      sb_dc_wr_entry
  ) && $stable(
      sb_dc_wr_line
  ) && $stable(
      sb_dc_wr_mask
  ));
  // An ownership request is shown only for a thread whose ready was high when it was loaded,
  // and a thread's pending request with its ready high is taken by the third cycle, whatever
  // the other thread does.
  logic [1:0] own_ready_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_ready_q <= 2'b00;
    else own_ready_q <= dc_sb_own_ready;
  end
  own_shown_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sb_own_valid |-> own_ready_q[sb_own_thread]);
  for (genvar t = 0; t < 2; t++) begin : g_own_turn
    int waited_q;
    wire taken = sb_own_valid && sb_own_thread == t && dc_sb_own_ready[t];
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waited_q <= 0;
      else if (own_pend_valid[t] && dc_sb_own_ready[t] && !taken) waited_q <= waited_q + 1;
      else waited_q <= 0;
    end
    own_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_pend_valid[t] && dc_sb_own_ready[t] && waited_q >= 2 |-> taken);
  end
  reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> sq_rel_ready == '0 && sq_rel_pair_ready == '0 && !sb_dc_lock_valid && !sb_dc_wr_valid && !sb_own_valid && !ord_valid &&
      !sb_drain_valid && ent_valid == '0);

  // LR HOLD BOUND
  for (genvar t = 0; t < 2; t++) begin : g_hold
    int run_q;
    logic [33:0] line_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q  <= 0;
        line_q <= '0;
      end else begin
        line_q <= sb_dc_hold_line[t*34+:34];
        if (!sb_dc_hold_valid[t]) run_q <= 0;
        else if (run_q != 0 && sb_dc_hold_line[t*34+:34] == line_q) run_q <= run_q + 1;
        else run_q <= 1;
      end
    end
    hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) run_q <= HOLD_MAX);
    holds_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(sb_dc_hold_valid == 2'b11 && sb_dc_hold_line[0+:34] == sb_dc_hold_line[34+:34]));
  end

  // WRITE ORDER
  // A write is outstanding from the cycle the L1 takes it to its done. The
  // order of entries is kept here from their valid bits, apart from the age
  // matrix, as an entry taken in a cycle is younger than every entry valid
  // before. An entry taken again is left out in its first cycle, before its
  // old row bits are cleared.
  logic [B-1:0] wr_out_q;
  logic [B-1:0] valid_prev_q;
  logic [B-1:0] taken_after_q[B];  // row e marks the entries taken before e

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q <= '0;
      valid_prev_q <= '0;
      for (int e = 0; e < B; e++) taken_after_q[e] <= '0;
    end else begin
      if (dc_sb_wr_done_valid) wr_out_q[dc_sb_wr_done_entry] <= 1'b0;
      if (sb_dc_wr_valid && dc_sb_wr_ready) wr_out_q[sb_dc_wr_entry] <= 1'b1;
      valid_prev_q <= ent_valid;
      for (int e = 0; e < B; e++) begin
        if (ent_valid[e] && !valid_prev_q[e]) taken_after_q[e] <= valid_prev_q;
        else taken_after_q[e] <= taken_after_q[e] & ~(ent_valid & ~valid_prev_q);
      end
    end
  end

  for (genvar e = 0; e < B; e++) begin : g_write_order
    for (genvar f = 0; f < B; f++) begin : g_other
      if (f > e) begin : g_pair
        writes_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(wr_out_q[e] && wr_out_q[f] && ent_thread[e] == ent_thread[f] &&
              line_of(e) == line_of(f)));
      end

      if (f != e) begin : g_epoch
        epoch_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            dc_sb_wr_done_valid && dc_sb_wr_done_entry == e |->
            !(ent_valid[f] && valid_prev_q[f] && ent_thread[f] == ent_thread[e] &&
              taken_after_q[e][f] &&
              ent_epoch[f*2+:2] != ent_epoch[e*2+:2]));
      end
    end
  end

  // FENCE PROGRESS
  // A pending fence whose thread holds no entry shows on ord_performed_* within
  // three cycles, and completes within three cycles of the first cycle in
  // which every probe queue slot busy at its report has reported done.
  localparam int REPORT_BOUND = 2;
  localparam int SEND_BOUND = 2;

  logic [15:0] busy_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_prev_q <= '0;
    else busy_prev_q <= dis_probe_busy;
  end

  for (genvar t = 0; t < 2; t++) begin : g_fence
    logic drained;
    logic reported_q;
    logic report_seen;
    logic [7:0] left_q;
    logic [7:0] left;
    int drained_wait_q;
    int send_wait_q;

    assign drained = fence_pending[t] && !(|(ent_valid & (t == 0 ? ~ent_thread : ent_thread)));
    assign report_seen = ord_performed_valid && ord_performed_thread == t;
    assign left = (report_seen && fence_pending[t]) ? busy_prev_q[t*8+:8] & ~dis_probe_done :
        left_q & ~dis_probe_done;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reported_q <= 1'b0;
        left_q <= '0;
        drained_wait_q <= 0;
        send_wait_q <= 0;
      end else begin
        if (report_seen && fence_pending[t]) reported_q <= 1'b1;
        if (ord_valid && ord_thread == t) reported_q <= 1'b0;
        left_q <= (ord_valid && ord_thread == t) ? '0 : left;
        if (!drained || reported_q || report_seen) drained_wait_q <= 0;
        else drained_wait_q <= drained_wait_q + 1;
        if (!reported_q || left != '0 || (ord_valid && ord_thread == t)) send_wait_q <= 0;
        else send_wait_q <= send_wait_q + 1;
      end
    end

    fence_reported :
    assert property (@(posedge clk) disable iff (!rst_n) drained_wait_q <= REPORT_BOUND);
    fence_sent :
    assert property (@(posedge clk) disable iff (!rst_n) send_wait_q <= SEND_BOUND);
  end

endmodule

bind lk_sb lk_sb_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_sb_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sq_rel_valid         (sq_rel_valid),
    .sq_rel_thread        (sq_rel_thread),
    .sq_rel_ready         (sq_rel_ready),
    .sq_rel_pair_ready    (sq_rel_pair_ready),
    .sq_rel_word0         (sq_rel_word0),
    .sq_rel_word1         (sq_rel_word1),
    .sq_rel_mask1         (sq_rel_mask1),
    .ent_valid            (ent_valid),
    .ent_thread           (ent_thread),
    .ent_line             (ent_line),
    .ent_epoch            (ent_epoch),
    .ent_open             (ent_open),
    .ent_state            (ent_state),
    .ent_atomic           (ent_atomic),
    .ent_inflight         (ent_inflight),
    .update_a             (u_release.update_a),
    .update_b             (u_release.update_b),
    .line_a               (line_a),
    .line_b               (line_b),
    .early_hit_a          (u_release.hit_a_q),
    .early_hit_b          (u_release.hit_b_q),
    .merge_a              (merge_a),
    .merge_b              (merge_b),
    .older                (older),
    .pick                 (pick),
    .sb_dc_lock_valid     (sb_dc_lock_valid),
    .dc_sb_lock_ready     (dc_sb_lock_ready),
    .sb_dc_lock_entry     (sb_dc_lock_entry),
    .sb_dc_lock_line      (sb_dc_lock_line),
    .sb_dc_lock_rd_banks  (sb_dc_lock_rd_banks),
    .dc_sb_lock_rsp_valid (dc_sb_lock_rsp_valid),
    .dc_sb_lock_rsp_entry (dc_sb_lock_rsp_entry),
    .dc_sb_lock_rsp_status(dc_sb_lock_rsp_status),
    .sb_dc_wr_valid       (sb_dc_wr_valid),
    .dc_sb_wr_ready       (dc_sb_wr_ready),
    .sb_dc_wr_entry       (sb_dc_wr_entry),
    .sb_dc_wr_line        (sb_dc_wr_line),
    .sb_dc_wr_banks       (sb_dc_wr_banks),
    .sb_dc_wr_mask        (sb_dc_wr_mask),
    .dc_sb_wr_done_valid  (dc_sb_wr_done_valid),
    .dc_sb_wr_done_entry  (dc_sb_wr_done_entry),
    .sb_own_valid         (sb_own_valid),
    .dc_sb_own_ready      (dc_sb_own_ready),
    .sb_own_thread        (sb_own_thread),
    .own_pend_valid       (u_drain.pend_valid_q),
    .writes_out           (u_drain.writes_q),
    .amo_load             (u_atomic.amo_load_q),
    .amo_entry            (u_atomic.amo_entry_q),
    .sb_dc_hold_valid     (sb_dc_hold_valid),
    .sb_dc_hold_line      (sb_dc_hold_line),
    .ord_valid            (ord_valid),
    .sb_drain_valid       (sb_drain_valid),
    .ord_thread           (ord_thread),
    .ord_performed_valid  (ord_performed_valid),
    .ord_performed_thread (ord_performed_thread),
    .dis_probe_busy       (dis_probe_busy),
    .dis_probe_done       (dis_probe_done),
    .fence_pending        (u_order.fence_pending_q)
);

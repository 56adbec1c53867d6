// Bound checkers of the disambiguation unit.
module lk_dis_filter_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    ins_valid_q,
    ins_idx_q,
    rm_valid,
    rm_idx,
    count_q,
    dec_sum,
    under,
    resident_q,
    flt_mode
);

  `include "lk_defs.vh"
  `include "lk_sizes.vh"

  localparam C = FLT_COUNTERS;
  localparam FIW = LK_FLT_IDX_W;
  localparam HIW = LK_FLT_HASHES * FIW;
  localparam CW = LK_FLT_CNT_W;
  localparam RM_HALVES = 2 * (LK_CMT_LOADS_MAX + 2);
  localparam RES_W = $clog2(2 * LQ_ENTRIES + 1);

  input logic clk;
  input logic rst_n;
  input logic [1:0] ins_valid_q;
  input logic [2*HIW-1:0] ins_idx_q;
  input logic [RM_HALVES-1:0] rm_valid;
  input logic [RM_HALVES*HIW-1:0] rm_idx;
  input logic [C-1:0] count_q[0:CW-1];
  input logic [C-1:0] dec_sum[0:4];
  input logic [C-1:0] under;
  input logic [RES_W-1:0] resident_q;
  input logic flt_mode;

  // SHADOW COUNTS
  // The exact number of resident halves hashing to each counter, kept from
  // the same inserts and removals the filter sees.
  int shadow[C];
  int shadow_resident;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < C; i++) shadow[i] <= 0;
      shadow_resident <= 0;
    end else begin
      int next[C];
      int halves;
      next = shadow;
      halves = shadow_resident;
      for (int p = 0; p < 2; p++) begin
        if (ins_valid_q[p]) begin
          next[ins_idx_q[p*HIW+:FIW]] += 1;
          next[ins_idx_q[p*HIW+FIW+:FIW]] += 1;
          halves++;
        end
      end
      for (int h = 0; h < RM_HALVES; h++) begin
        if (rm_valid[h]) begin
          next[rm_idx[h*HIW+:FIW]] -= 1;
          next[rm_idx[h*HIW+FIW+:FIW]] -= 1;
          halves--;
        end
      end
      shadow <= next;
      shadow_resident <= halves;
    end
  end

  logic false_negative;
  logic count_differs;

  always_comb begin
    false_negative = 1'b0;
    count_differs  = 1'b0;
    for (int i = 0; i < C; i++) begin
      int value;
      value = 0;
      for (int plane = 0; plane < CW; plane++) value |= int'(count_q[plane][i]) << plane;
      if (shadow[i] > 0 && value == 0) false_negative = 1'b1;
      if (shadow[i] != value) count_differs = 1'b1;
    end
  end

  // DECREMENT COUNT
  // As in the formal filter count proof, each counter's decrement is the number of removal
  // slots that name it.
  logic dec_differs;

  always_comb begin
    int slots[C];
    dec_differs = 1'b0;
    for (int i = 0; i < C; i++) slots[i] = 0;
    for (int h = 0; h < RM_HALVES; h++) begin
      if (rm_valid[h]) begin
        slots[rm_idx[h*HIW+:FIW]]++;
        slots[rm_idx[h*HIW+FIW+:FIW]]++;
      end
    end
    for (int i = 0; i < C; i++) begin
      int value;
      value = 0;
      for (int plane = 0; plane < 5; plane++) value |= int'(dec_sum[plane][i]) << plane;
      if (slots[i] != value) dec_differs = 1'b1;
    end
  end

  a_dec_count :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_differs);

  // NO FALSE NEGATIVE
  // Outside full-search mode every counter of a resident half is non-zero,
  // and every counter holds exactly its shadow count.
  a_no_false_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !flt_mode |-> !false_negative);

  a_exact_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !flt_mode |-> !count_differs);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !flt_mode |-> under == '0);

  a_resident :
  assert property (@(posedge clk) disable iff (!rst_n) int'(resident_q) == shadow_resident);

  // MODE IS STICKY UNTIL THE THREAD DRAINS
  a_mode_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_mode && resident_q != '0 |=> flt_mode);

  a_mode_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_mode && resident_q == '0 |=> !flt_mode);

endmodule

module lk_dis_queue_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    dc_sb_lev_valid,
    dc_sb_lev_inv,
    dc_sbw_valid,
    dis_lev_ready,
    dis_sb_ready,
    arr_valid,
    write_hot,
    valid_q,
    waiting_q,
    probe_hot,
    lcam_valid,
    lcam_hot,
    result_valid,
    result_slot,
    line_done,
    pend_q,
    wr_seen,
    dis_probe_done,
    writing_q,
    write_end
);

  localparam Q = 8;

  input logic clk;
  input logic rst_n;
  input logic dc_sb_lev_valid;
  input logic dc_sb_lev_inv;
  input logic dc_sbw_valid;
  input logic dis_lev_ready;
  input logic dis_sb_ready;
  input logic [2:0] arr_valid;
  input logic [Q-1:0] write_hot;
  input logic [Q-1:0] valid_q;
  input logic [Q-1:0] waiting_q;
  input logic [Q-1:0] probe_hot;
  input logic lcam_valid;
  input logic [Q-1:0] lcam_hot;
  input logic result_valid;
  input logic [2:0] result_slot;
  input logic [Q-1:0] line_done;
  input logic [1:0] pend_q;
  input logic wr_seen;
  input logic [Q-1:0] dis_probe_done;
  input logic [Q-1:0] writing_q;
  input logic [Q-1:0] write_end;

  // EVENT HANDSHAKES
  // An invalidation comes only in the cycle after a ready, and a store
  // buffer write is sent only while ready, so every event finds a free entry.
  a_inv_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_sb_lev_valid && dc_sb_lev_inv |-> $past(dis_lev_ready));

  a_write_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_seen |-> $past(dis_sb_ready));

  a_write_event_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dc_sbw_valid |-> pend_q != '0);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(write_hot) == $countones(arr_valid));

  a_snapshot_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (write_hot & valid_q) == '0);

  // SEARCH PIPELINE
  a_probe_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(probe_hot) && (probe_hot & ~(valid_q & waiting_q)) == '0);

  a_search_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    lcam_valid |-> $onehot(lcam_hot) && (lcam_hot & ~(valid_q & ~waiting_q)) == '0);

  a_result_entry :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> valid_q[result_slot]);

  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (line_done & ~valid_q) == '0);

  a_done_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (dis_probe_done & valid_q) == '0);

  // EVERY ENTRY ENDS
  for (genvar slot = 0; slot < Q; slot++) begin : g_slot
    a_entry_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(valid_q[slot]) |-> ##[1:64] !valid_q[slot]);
  end

  // PROBE AND WRITE BOUNDS
  // An arrival is younger than every entry, and the oldest waiting entry probes
  // in every cycle, so at most seven probes go before it. A write entry waits
  // for its own report. The L1 writes each of the seven other banks within
  // nine cycles once it is urgent, twice that while the other queue entry goes
  // first, and the report comes two cycles after the last bank.
  localparam PROBE_BOUND = 8;
  localparam WRITE_BOUND = 7 * 9 * 2 + 2;

  for (genvar slot = 0; slot < Q; slot++) begin : g_bound
    a_probed_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_hot[slot] |-> ##[1:PROBE_BOUND] probe_hot[slot]);

    a_write_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(writing_q[slot]) |-> ##[0:WRITE_BOUND-1] write_end[slot]);

    a_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing_q[slot] && !write_end[slot] |=> writing_q[slot]);
  end

endmodule

module lk_dis_viol_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,
    kill_valid,
    kill_rob,
    store_ok,
    store_hot,
    dis_viol_valid,
    dis_viol_thread,
    dis_viol_kill,
    dis_viol_rob,
    dis_viol_store
);

  input logic clk;
  input logic rst_n;
  input logic [1:0] kill_valid;
  input logic [15:0] kill_rob;
  input logic store_ok;
  input logic [1:0] store_hot;
  input logic dis_viol_valid;
  input logic dis_viol_thread;
  input logic [1:0] dis_viol_kill;
  input logic [7:0] dis_viol_rob;
  input logic dis_viol_store;

  function automatic logic at_or_after(input logic [7:0] rob, input logic [7:0] from);
    logic [7:0] gap;
    gap = rob - from;
    return !gap[7];
  endfunction

  logic [1:0] kill_valid_prev;
  logic [15:0] kill_rob_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_valid_prev <= '0;
      kill_rob_prev   <= '0;
    end else begin
      kill_valid_prev <= kill_valid;
      kill_rob_prev   <= kill_rob;
    end
  end

  // A STORE VIOLATION GOES OUT IN S5
  a_store_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_ok |-> dis_viol_valid && store_hot[dis_viol_thread]);

  // THE KILL VECTOR NAMES THE REPORTED THREAD
  a_kill_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    dis_viol_kill == (dis_viol_valid ? 2'b01 << dis_viol_thread : 2'b00));

  // NO VIOLATION NAMES A LOAD THE LAST CYCLE'S KILL REMOVED
  a_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dis_viol_valid |->
    !(kill_valid_prev[dis_viol_thread] &&
      at_or_after(dis_viol_rob, kill_rob_prev[dis_viol_thread*8+:8])));

endmodule

bind lk_dis_filter lk_dis_filter_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_dis_filter_chk (
    .*
);

bind lk_dis_queue lk_dis_queue_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_dis_queue_chk (
    .*
);

bind lk_dis_viol lk_dis_viol_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_dis_viol_chk (
    .*
);

// Bound checker of one forwarding pipe.
module lk_fwd_chk #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic ld_valid_s2,
    input logic ld_thread_s2,
    input logic [7:0] ld_rob_s2,
    input logic valid_s3,
    input logic thread_s3,
    input logic [SQ_ENTRIES-1:0] sq_youngest,
    input logic [15:0] sb_youngest,
    input logic [SQ_ENTRIES-1:0] sq_fwd_thread,
    input logic [SQ_ENTRIES*8-1:0] sq_fwd_rob,
    input logic [SQ_ENTRIES-1:0] sq_fwd_committed,
    input logic [15:0] sb_fwd_thread,
    input logic fwd_valid_s4,
    input logic [2:0] fwd_outcome_s4,
    input logic [2:0] fwd_reason_s4,
    input logic [$clog2(SQ_ENTRIES)-1:0] fwd_sq_s4,
    input logic [7:0] fwd_rob_s4,
    input logic [63:0] fwd_word_s4
);

  `include "lk_defs.vh"

  function automatic logic older(logic [7:0] first, logic [7:0] second);
    logic [7:0] distance;
    distance = first - second;
    return distance[7];
  endfunction

  // LOAD ROB ID ALONG THE PIPE
  logic [7:0] rob_s3;
  logic [7:0] rob_s4;
  logic sq_decided_s4;
  logic sq_committed_s4;  // a committed store is older whatever its ROB id

  always_ff @(posedge clk) begin
    rob_s3 <= ld_rob_s2;
    rob_s4 <= rob_s3;
    sq_decided_s4 <= |sq_youngest;
    sq_committed_s4 <= |(sq_youngest & sq_fwd_committed);
  end

  // ONE DECIDING STORE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sq_youngest));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sb_youngest));
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s3 |-> sq_youngest == '0 && sb_youngest == '0);

  // SAME THREAD AND OLDER
  for (genvar entry = 0; entry < SQ_ENTRIES; entry++) begin : g_sq
    assert property (@(posedge clk) disable iff (!rst_n)
        sq_youngest[entry] |-> sq_fwd_thread[entry] == thread_s3 &&
            (sq_fwd_committed[entry] || older(
        sq_fwd_rob[entry*8+:8], rob_s3
    )));
  end
  for (genvar entry = 0; entry < 16; entry++) begin : g_sb
    assert property (@(posedge clk) disable iff (!rst_n)
        sb_youngest[entry] |-> sb_fwd_thread[entry] == thread_s3);
  end

  // RESULT
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 |-> fwd_outcome_s4 inside {LK_OUT_HIT, LK_OUT_FWD_SQ, LK_OUT_FWD_SB, LK_OUT_REPLAY});
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 && fwd_outcome_s4 == LK_OUT_FWD_SQ |-> sq_decided_s4 &&
          (sq_committed_s4 || older(
      fwd_rob_s4, rob_s4
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 && fwd_outcome_s4 != LK_OUT_REPLAY |-> fwd_reason_s4 == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 && fwd_outcome_s4 == LK_OUT_REPLAY |->
          fwd_reason_s4 inside {LK_RPL_STDATA, LK_RPL_PARTIAL, LK_RPL_ATOMIC});
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 && (fwd_outcome_s4 == LK_OUT_HIT || fwd_outcome_s4 == LK_OUT_REPLAY) |->
          fwd_word_s4 == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid_s4 && fwd_outcome_s4 != LK_OUT_FWD_SQ && !sq_decided_s4 |-> fwd_sq_s4 == '0);

endmodule

bind lk_fwd_pipe lk_fwd_chk #(
    .LQ_ENTRIES  (LQ_ENTRIES),
    .SQ_ENTRIES  (SQ_ENTRIES),
    .FLT_COUNTERS(FLT_COUNTERS)
) u_lk_fwd_chk (
    .sq_youngest(u_sq_search.youngest),
    .sb_youngest(u_sb_search.youngest),
    .*
);

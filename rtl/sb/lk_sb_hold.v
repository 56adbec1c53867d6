// Store buffer reservations, LR holds and yields of both threads.
module lk_sb_hold #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    amo_exec,
    amo_is_lr,
    amo_is_sc,
    amo_thread,
    amo_line_addr,
    done_write,
    done_thread,
    done_line,

    dc_sb_hold_snoop,
    dc_sb_lev_valid,
    dc_sb_lev_line,
    dc_sb_lev_inv,

    resv_valid,
    resv_line,
    hold_valid,
    hold_line,
    yield_valid,
    yield_line,
    yield_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LW = LK_LINE_W;

  input wire clk;
  input wire rst_n;

  // ATOMIC EXECUTION AND WRITES
  input wire amo_exec;
  input wire amo_is_lr;
  input wire amo_is_sc;
  input wire [LK_TID_W-1:0] amo_thread;
  input wire [LW-1:0] amo_line_addr;
  input wire done_write;  // a store buffer write into the L1 is done
  input wire [LK_TID_W-1:0] done_thread;
  input wire [LW-1:0] done_line;

  // L1 SNOOPS AND LINE EVENTS
  input wire [LK_THREADS-1:0] dc_sb_hold_snoop;
  input wire dc_sb_lev_valid;
  input wire [LW-1:0] dc_sb_lev_line;
  input wire dc_sb_lev_inv;

  // PER-THREAD STATE
  output wire [LK_THREADS-1:0] resv_valid;
  output wire [LK_THREADS*LW-1:0] resv_line;
  output wire [LK_THREADS-1:0] hold_valid;
  output wire [LK_THREADS*LW-1:0] hold_line;
  output reg [LK_THREADS-1:0] yield_valid;  // per thread whose hold ended
  output reg [LK_THREADS*LW-1:0] yield_line;
  output wire [LK_THREADS-1:0] yield_set;  // a yield starts at this edge

  integer i;
  genvar e;

  // RESERVATIONS AND HOLDS
  wire amo_yielded = (yield_valid[0] && yield_line[0+:LW] == amo_line_addr) ||
      (yield_valid[1] && yield_line[LW+:LW] == amo_line_addr);

  generate
    for (e = 0; e < LK_THREADS; e = e + 1) begin : g_resv
      lk_sb_resv #(
          .LQ_ENTRIES  (LQ_ENTRIES),
          .SQ_ENTRIES  (SQ_ENTRIES),
          .FLT_COUNTERS(FLT_COUNTERS)
      ) u_resv (
          .clk              (clk),
          .rst_n            (rst_n),
          .lr_exec          (amo_exec && amo_is_lr && amo_thread == e),
          .sc_exec          (amo_exec && amo_is_sc && amo_thread == e),
          .exec_line        (amo_line_addr),
          .other_write_valid(done_write && done_thread != e),
          .other_write_line (done_line),
          .lev_valid        (dc_sb_lev_valid),
          .lev_line         (dc_sb_lev_line),
          .lev_inv          (dc_sb_lev_inv),
          .other_hold_valid (hold_valid[1-e]),
          .other_hold_line  (hold_line[(1-e)*LW+:LW]),
          .hold_snoop       (dc_sb_hold_snoop[e]),
          .yield_hit        (amo_yielded),
          .resv_valid       (resv_valid[e]),
          .resv_line        (resv_line[e*LW+:LW]),
          .hold_valid       (hold_valid[e]),
          .hold_line        (hold_line[e*LW+:LW]),
          .yield_set        (yield_set[e])
      );
    end
  endgenerate

  // YIELDS
  // A yield ends with the line event of its line, which every answered snoop reports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_valid <= {LK_THREADS{1'b0}};
      yield_line  <= {LK_THREADS * LW{1'b0}};
    end else begin
      for (i = 0; i < LK_THREADS; i = i + 1) begin
        if (yield_set[i]) begin
          yield_valid[i] <= 1'b1;
          yield_line[i*LW+:LW] <= hold_line[i*LW+:LW];
        end else if (dc_sb_lev_valid && dc_sb_lev_line == yield_line[i*LW+:LW]) begin
          yield_valid[i] <= 1'b0;
        end
      end
    end
  end

endmodule

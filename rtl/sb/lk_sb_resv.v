// Reservation and LR hold of one thread.
module lk_sb_resv #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    clk,
    rst_n,

    lr_exec,
    sc_exec,
    exec_line,
    other_write_valid,
    other_write_line,
    lev_valid,
    lev_line,
    lev_inv,
    other_hold_valid,
    other_hold_line,
    hold_snoop,
    yield_hit,

    resv_valid,
    resv_line,
    hold_valid,
    hold_line,
    yield_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNT_W = $clog2(LK_LR_HOLD_CYCLES);
  localparam [COUNT_W:0] HOLD_LAST = LK_LR_HOLD_CYCLES - 1;
  localparam [COUNT_W-1:0] LAST_COUNT = HOLD_LAST[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire lr_exec;
  input wire sc_exec;
  input wire [LK_LINE_W-1:0] exec_line;
  input wire other_write_valid;
  input wire [LK_LINE_W-1:0] other_write_line;
  input wire lev_valid;
  input wire [LK_LINE_W-1:0] lev_line;
  input wire lev_inv;
  input wire other_hold_valid;
  input wire [LK_LINE_W-1:0] other_hold_line;
  input wire hold_snoop;
  input wire yield_hit;  // the line was yielded to a waiting snoop

  output reg resv_valid;
  output reg [LK_LINE_W-1:0] resv_line;
  output reg hold_valid;
  output reg [LK_LINE_W-1:0] hold_line;
  output wire yield_set;

  reg [COUNT_W-1:0] hold_count;

  // RESERVATION
  wire resv_broken = resv_valid &&
      ((lev_valid && lev_inv && lev_line == resv_line) ||
       (other_write_valid && other_write_line == resv_line));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_valid <= 1'b0;
      resv_line  <= {LK_LINE_W{1'b0}};
    end else if (lr_exec) begin
      resv_valid <= 1'b1;
      resv_line  <= exec_line;
    end else if (sc_exec || resv_broken) begin
      resv_valid <= 1'b0;
    end
  end

  // HOLD
  // A repeated LR to the held line changes nothing, so a loop of LRs cannot keep a
  // snoop waiting past one hold. An LR granted just before its hold expired executes
  // after the yield is set and starts no new hold. Holds of the two threads never cover
  // one line.
  wire same_line = hold_valid && (hold_line == exec_line);
  wire other_holds = other_hold_valid && (other_hold_line == exec_line);
  wire expire = hold_valid && (hold_count == LAST_COUNT);
  wire hold_end = hold_valid && (expire || sc_exec || resv_broken || (lr_exec && !same_line));
  wire hold_start = lr_exec && !same_line && !other_holds && !yield_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_line  <= {LK_LINE_W{1'b0}};
      hold_count <= {COUNT_W{1'b0}};
    end else if (hold_start) begin
      hold_valid <= 1'b1;
      hold_line  <= exec_line;
      hold_count <= {COUNT_W{1'b0}};
    end else if (hold_end) begin
      hold_valid <= 1'b0;
    end else if (hold_valid) begin
      hold_count <= hold_count + 1'b1;
    end
  end

  assign yield_set = hold_end && hold_snoop;

endmodule

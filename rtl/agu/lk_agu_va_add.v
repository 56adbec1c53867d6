// Virtual address of a 64-bit base and a signed 12-bit offset.
module lk_agu_va_add (
    base,
    offset,
    va
);
  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HIGH_W = LK_XLEN - LK_OFFSET_W;
  localparam RUN_W = HIGH_W - 1;  // no bit sits above the top one
  localparam LEVELS = $clog2(RUN_W);

  input wire [LK_XLEN-1:0] base;
  input wire [LK_OFFSET_W-1:0] offset;
  output wire [LK_XLEN-1:0] va;

  // LOW ADD
  wire [LK_OFFSET_W:0] low = {1'b0, base[LK_OFFSET_W-1:0]} + {1'b0, offset};
  wire low_carry = low[LK_OFFSET_W];
  wire offset_negative = offset[LK_OFFSET_W-1];
  wire [HIGH_W-1:0] high = base[LK_XLEN-1:LK_OFFSET_W];

  // PREFIX TREES
  // All-ones and all-zeros runs of the high base bits, as Sklansky trees of
  // two-input gates. Written out so that synthesis does not fold the
  // increment and decrement into one ripple adder behind the low carry.
  wire [(LEVELS+1)*RUN_W-1:0] ones_run;
  wire [(LEVELS+1)*RUN_W-1:0] zeros_run;

  assign ones_run[RUN_W-1:0]  = high[RUN_W-1:0];
  assign zeros_run[RUN_W-1:0] = ~high[RUN_W-1:0];

  genvar level;
  genvar bit_index;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [RUN_W-1:0] ones_in = ones_run[level*RUN_W+:RUN_W];
      wire [RUN_W-1:0] zeros_in = zeros_run[level*RUN_W+:RUN_W];

      for (bit_index = 0; bit_index < RUN_W; bit_index = bit_index + 1) begin : g_bit
        if (((bit_index >> level) & 1) == 1) begin : g_merge
          assign ones_run[(level+1)*RUN_W+bit_index] =
              ones_in[bit_index] && ones_in[((bit_index>>level)<<level)-1];
          assign zeros_run[(level+1)*RUN_W+bit_index] =
              zeros_in[bit_index] && zeros_in[((bit_index>>level)<<level)-1];
        end else begin : g_pass
          assign ones_run[(level+1)*RUN_W+bit_index]  = ones_in[bit_index];
          assign zeros_run[(level+1)*RUN_W+bit_index] = zeros_in[bit_index];
        end
      end
    end
  endgenerate

  // RUNS UNDER EACH HIGH BIT
  wire [HIGH_W-1:0] ones_below = {ones_run[LEVELS*RUN_W+:RUN_W], 1'b1};
  wire [HIGH_W-1:0] zeros_below = {zeros_run[LEVELS*RUN_W+:RUN_W], 1'b1};

  // CARRY SELECT
  // A carry out of a non-negative offset steps the high bits up, no carry
  // under a negative offset steps them down. Both results are ready before
  // the low carry, which picks one in the last gate.
  wire [HIGH_W-1:0] high_carry = high ^ (ones_below & {HIGH_W{!offset_negative}});
  wire [HIGH_W-1:0] high_no_carry = high ^ (zeros_below & {HIGH_W{offset_negative}});

  assign va = {low_carry ? high_carry : high_no_carry, low[LK_OFFSET_W-1:0]};

endmodule

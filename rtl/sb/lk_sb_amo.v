// Atomic memory operation ALU on one doubleword.
module lk_sb_amo #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    op,
    word,
    upper,
    loaded,
    a,
    b,
    stored,
    value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [LK_AMO_OP_W-1:0] op;
  input wire word;  // WORD access
  input wire upper;  // WORD access in bytes 7:4
  input wire [LK_XLEN-1:0] loaded;  // doubleword read from the L1
  input wire [LK_XLEN-1:0] a;  // loaded value, extended as the compare needs
  input wire [LK_XLEN-1:0] b;  // rs2, extended as the compare needs
  output wire [LK_XLEN-1:0] stored;  // doubleword to write back
  output wire [LK_XLEN-1:0] value;  // old value for the ordered completion

  localparam LEVELS = $clog2(LK_XLEN);
  localparam TREES = 2;  // the add, and a minus b for the compares
  localparam GEN_W = (LEVELS + 1) * LK_XLEN;
  localparam PROP_W = LEVELS * LK_XLEN;

  // PREFIX TREES
  // The carries come from Sklansky trees written out by hand, so that synthesis does not
  // build a ripple of full adders. The compares have a tree of their own to keep the op off
  // the adder inputs. A group that reaches bit 0 needs no propagate, so it is left out.
  wire [LK_XLEN-1:0] add_propagate;
  wire [TREES*GEN_W-1:0] group_generate;
  wire [TREES*PROP_W-1:0] group_propagate;

  genvar tree;
  genvar level;
  genvar bit_index;

  generate
    for (tree = 0; tree < TREES; tree = tree + 1) begin : g_tree
      wire [LK_XLEN-1:0] addend = (tree == 1) ? ~b : b;
      wire carry_in = (tree == 1);
      wire [LK_XLEN-1:0] propagate_bit = a ^ addend;
      wire [LK_XLEN-1:0] generate_bit = a & addend;

      if (tree == 0) begin : g_sum
        assign add_propagate = propagate_bit;
      end
      assign group_generate[tree*GEN_W+:LK_XLEN] = {
        generate_bit[LK_XLEN-1:1], generate_bit[0] || (propagate_bit[0] && carry_in)
      };
      assign group_propagate[tree*PROP_W+1+:LK_XLEN-1] = propagate_bit[LK_XLEN-1:1];

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam GEN_IN = tree * GEN_W + level * LK_XLEN;
        localparam PROP_IN = tree * PROP_W + level * LK_XLEN;

        for (bit_index = 0; bit_index < LK_XLEN; bit_index = bit_index + 1) begin : g_bit
          localparam LOW = ((bit_index >> level) << level) - 1;  // top bit of the group below

          if (((bit_index >> level) & 1) == 1) begin : g_merge
            assign group_generate[GEN_IN+LK_XLEN+bit_index] = group_generate[GEN_IN+bit_index] ||
                (group_propagate[PROP_IN+bit_index] && group_generate[GEN_IN+LOW]);
            if (bit_index >= (2 << level)) begin : g_propagate
              assign group_propagate[PROP_IN+LK_XLEN+bit_index] =
                  group_propagate[PROP_IN+bit_index] && group_propagate[PROP_IN+LOW];
            end
          end else begin : g_pass
            assign group_generate[GEN_IN+LK_XLEN+bit_index] = group_generate[GEN_IN+bit_index];
            if (bit_index >= (2 << level)) begin : g_propagate
              assign group_propagate[PROP_IN+LK_XLEN+bit_index] =
                  group_propagate[PROP_IN+bit_index];
            end
          end
        end
      end
    end
  endgenerate

  // SUM AND COMPARES
  wire [LK_XLEN-2:0] add_carry = group_generate[LEVELS*LK_XLEN+:LK_XLEN-1];
  wire [LK_XLEN-1:0] sum = add_propagate ^ {add_carry, 1'b0};
  wire less_unsigned = !group_generate[GEN_W+LEVELS*LK_XLEN+LK_XLEN-1];
  wire less_signed = (a[LK_XLEN-1] != b[LK_XLEN-1]) ? a[LK_XLEN-1] : less_unsigned;

  // OPERATION
  // A WORD operand comes extended to 64 bits, so one 64-bit ALU serves both sizes.
  reg [LK_XLEN-1:0] result;

  always @(*) begin
    case (op)
      LK_AMO_SWAP: result = b;
      LK_AMO_ADD: result = sum;
      LK_AMO_XOR: result = a ^ b;
      LK_AMO_AND: result = a & b;
      LK_AMO_OR: result = a | b;
      LK_AMO_MIN: result = less_signed ? a : b;
      LK_AMO_MAX: result = less_signed ? b : a;
      LK_AMO_MINU: result = less_unsigned ? a : b;
      LK_AMO_MAXU: result = less_unsigned ? b : a;
      default: result = b;
    endcase
  end

  // RESULT IN PLACE
  wire [31:0] loaded_word = upper ? loaded[63:32] : loaded[31:0];

  assign stored = !word ? result :
      upper ? {result[31:0], loaded[31:0]} : {loaded[63:32], result[31:0]};
  assign value = word ? {{32{loaded_word[31]}}, loaded_word} : loaded;

endmodule

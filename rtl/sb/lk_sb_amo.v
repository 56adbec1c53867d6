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

  // ADDER INPUTS
  // The compares of MIN and MAX subtract on the adder of ADD.
  wire subtract = (op == LK_AMO_MIN) || (op == LK_AMO_MAX) || (op == LK_AMO_MINU) ||
      (op == LK_AMO_MAXU);
  wire [LK_XLEN-1:0] addend = subtract ? ~b : b;
  wire [LK_XLEN-1:0] bit_propagate = a ^ addend;
  wire [LK_XLEN-1:0] bit_generate = a & addend;

  // PREFIX TREE
  // Carries of every bit from a Sklansky tree of generate and propagate pairs, written out
  // so that synthesis does not build the add as a ripple of full adders. A group that
  // already reaches bit 0 needs no propagate, so those bits are left out.
  wire [(LEVELS+1)*LK_XLEN-1:0] group_generate;
  wire [LEVELS*LK_XLEN-1:0] group_propagate;

  assign group_generate[LK_XLEN-1:0] = {
    bit_generate[LK_XLEN-1:1], bit_generate[0] || (bit_propagate[0] && subtract)
  };
  assign group_propagate[LK_XLEN-1:1] = bit_propagate[LK_XLEN-1:1];

  genvar level;
  genvar bit_index;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [LK_XLEN-1:0] generate_in = group_generate[level*LK_XLEN+:LK_XLEN];

      for (bit_index = 0; bit_index < LK_XLEN; bit_index = bit_index + 1) begin : g_bit
        localparam LOW = ((bit_index >> level) << level) - 1;  // top bit of the group below

        if (((bit_index >> level) & 1) == 1) begin : g_merge
          assign group_generate[(level+1)*LK_XLEN+bit_index] = generate_in[bit_index] ||
              (group_propagate[level*LK_XLEN+bit_index] && generate_in[LOW]);
          if (bit_index >= (2 << level)) begin : g_propagate
            assign group_propagate[(level+1)*LK_XLEN+bit_index] =
                group_propagate[level*LK_XLEN+bit_index] && group_propagate[level*LK_XLEN+LOW];
          end
        end else begin : g_pass
          assign group_generate[(level+1)*LK_XLEN+bit_index] = generate_in[bit_index];
          if (bit_index >= (2 << level)) begin : g_propagate
            assign group_propagate[(level+1)*LK_XLEN+bit_index] =
                group_propagate[level*LK_XLEN+bit_index];
          end
        end
      end
    end
  endgenerate

  // SUM AND COMPARES
  // The carry out of a minus b is set exactly when a is not below b, unsigned.
  wire [LK_XLEN-1:0] carry_out = group_generate[LEVELS*LK_XLEN+:LK_XLEN];
  wire [LK_XLEN-1:0] sum = bit_propagate ^ {carry_out[LK_XLEN-2:0], subtract};
  wire less_unsigned = !carry_out[LK_XLEN-1];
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

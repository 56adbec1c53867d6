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

  // OPERATION
  // A WORD operand comes extended to 64 bits, so one 64-bit ALU serves both sizes.
  wire less_signed = $signed(a) < $signed(b);
  wire less_unsigned = a < b;
  reg [LK_XLEN-1:0] result;

  always @(*) begin
    case (op)
      LK_AMO_SWAP: result = b;
      LK_AMO_ADD: result = a + b;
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

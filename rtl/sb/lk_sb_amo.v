// Atomic memory operation ALU on one doubleword.
module lk_sb_amo #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    op,
    size,
    upper,
    loaded,
    operand,
    stored,
    value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [LK_AMO_OP_W-1:0] op;
  input wire [LK_SIZE_W-1:0] size;
  input wire upper;  // WORD access in bytes 7:4
  input wire [LK_XLEN-1:0] loaded;  // doubleword read from the L1
  input wire [LK_XLEN-1:0] operand;  // rs2 in place
  output wire [LK_XLEN-1:0] stored;  // doubleword to write back
  output wire [LK_XLEN-1:0] value;  // old value for the ordered completion

  wire word = (size == LK_SIZE_WORD);
  wire unsigned_op = (op == LK_AMO_MINU) || (op == LK_AMO_MAXU);

  // OPERANDS
  // A WORD operand is extended to 64 bits, by sign or by zero as the compare needs,
  // so one 64-bit ALU serves both sizes.
  wire [31:0] loaded_word = upper ? loaded[63:32] : loaded[31:0];
  wire [31:0] operand_word = upper ? operand[63:32] : operand[31:0];
  wire [LK_XLEN-1:0] a = !word ? loaded :
      unsigned_op ? {32'b0, loaded_word} : {{32{loaded_word[31]}}, loaded_word};
  wire [LK_XLEN-1:0] b = !word ? operand :
      unsigned_op ? {32'b0, operand_word} : {{32{operand_word[31]}}, operand_word};

  // OPERATION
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
  assign stored = !word ? result :
      upper ? {result[31:0], loaded[31:0]} : {loaded[63:32], result[31:0]};
  assign value = word ? {{32{loaded_word[31]}}, loaded_word} : loaded;

endmodule

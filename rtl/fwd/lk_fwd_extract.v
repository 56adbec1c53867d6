// Sign- or zero-extended load value from a 16-byte window.
module lk_fwd_extract (
    window,
    addr,
    size,
    signed_load,
    value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [2*LK_XLEN-1:0] window;  // half 1 doubleword above half 0
  input wire [LK_WORD_OFF_W-1:0] addr;
  input wire [LK_SIZE_W-1:0] size;
  input wire signed_load;
  output reg [LK_XLEN-1:0] value;

  // BYTE SHIFT
  // Bytes above the first eight after the shift are never selected.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*LK_XLEN-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = window >> {addr, 3'b000};

  // EXTEND
  always @(*) begin
    case (size)
      LK_SIZE_BYTE: value = {{56{signed_load & shifted[7]}}, shifted[7:0]};
      LK_SIZE_HALF: value = {{48{signed_load & shifted[15]}}, shifted[15:0]};
      LK_SIZE_WORD: value = {{32{signed_load & shifted[31]}}, shifted[31:0]};
      default:      value = shifted[63:0];
    endcase
  end

endmodule

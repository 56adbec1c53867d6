// SSIT index of a PC.
module lk_mdp_hash (
    pc,
    index
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PC[0] and PC[47:41] are left out, because bit 0 is always zero and the top bits hardly change
  // within a program.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LK_PC_W-1:0] pc;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [LK_SSIT_IDX_W-1:0] index;

  // FOLD OF PC[40:1]
  assign index = pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31];

endmodule

// Store-data pipe that passes the std transfer to the SQ data write.
module lk_agu_std #(
    parameter LQ_ENTRIES   = 72,
    parameter SQ_ENTRIES   = 56,
    parameter FLT_COUNTERS = 512
) (
    std_valid,
    std_thread,
    std_ready,
    sq_std_ready,
    agu_std_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lk_defs.vh"
  `include "lk_sizes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire std_valid;
  input wire [LK_TID_W-1:0] std_thread;
  output wire [LK_THREADS-1:0] std_ready;
  input wire [LK_THREADS-1:0] sq_std_ready;
  output wire agu_std_valid;

  // registered SQ ready passed through
  assign std_ready = sq_std_ready;
  assign agu_std_valid = std_valid && sq_std_ready[std_thread];

endmodule

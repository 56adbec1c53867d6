package lk_tb_pkg;
  `include "lk_defs.vh"
  `include "lk_regmap.vh"

  longint lk_cycle;  // cycle 0 ends at the first rising edge

  `include "lk_mem.svh"
  `include "lk_l2_model.svh"
  `include "lk_ptw_model.svh"
  `include "lk_rvwmo.svh"
  `include "lk_core.svh"
  `include "lk_gen.svh"
  `include "lk_trace.svh"
  `include "lk_reg_agent.svh"
  `include "lk_xlat.svh"
  `include "lk_case_xlat.svh"
  `include "lk_env.svh"
endpackage

+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/unit/dc
-f dv/macros/macros.f
-f rtl/dc/dc.f
dv/sva/lk_dc_chk.sv
dv/unit/dc/dc_if.sv
dv/unit/dc/dc_mem.sv
dv/unit/dc/dc_l2.sv
dv/unit/dc/dc_sb_agent.sv
dv/unit/dc/dc_ld_agent.sv
dv/unit/dc/dc_plru.sv
dv/unit/dc/dc_env.sv
dv/unit/dc/tb.sv

+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/top
-f dv/macros/macros.f
dv/top/lk_core_if.sv
dv/top/lk_l2_if.sv
dv/top/lk_ptw_if.sv
dv/top/lk_tb_pkg.sv
dv/top/lk_l1_wr_mon.sv
dv/gls/lk_reset_x_chk.sv
dv/top/tb.sv

+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/top
-f dv/macros/macros.f
-f rtl/lk_lsu.f
dv/top/lk_core_if.sv
dv/top/lk_l2_if.sv
dv/top/lk_ptw_if.sv
dv/top/lk_tb_pkg.sv
dv/top/lk_l1_wr_mon.sv
dv/sva/lk_lsu_chk.sv
dv/sva/lk_alloc_chk.sv
dv/sva/lk_agu_chk.sv
dv/sva/lk_lq_chk.sv
dv/sva/lk_sq_chk.sv
dv/sva/lk_fwd_chk.sv
dv/sva/lk_rpl_chk.sv
dv/sva/lk_sb_chk.sv
dv/sva/lk_tlb_chk.sv
dv/sva/lk_dc_chk.sv
dv/sva/lk_mdp_chk.sv
dv/sva/lk_dis_chk.sv
dv/sva/lk_cov.sv
dv/top/tb.sv

+incdir+rtl/include
+incdir+rtl/common
-f dv/macros/macros.f
-f rtl/lk_lsu.f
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
dv/unit/lsu_smoke/tb.sv

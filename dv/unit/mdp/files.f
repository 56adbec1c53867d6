+incdir+rtl/include
+incdir+rtl/common
-f dv/macros/macros.f
-f rtl/mdp/mdp.f
dv/sva/lk_mdp_chk.sv
dv/unit/mdp/mdp_model.sv
dv/unit/mdp/tb.sv

+incdir+rtl/include
+incdir+rtl/common
-f rtl/rpl/rpl.f
dv/sva/lk_rpl_chk.sv
dv/unit/rpl/rpl_model.sv
dv/unit/rpl/rpl_ref.sv
dv/unit/rpl/tb.sv

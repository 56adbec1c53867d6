+incdir+rtl/include
+incdir+rtl/common
-f rtl/fwd/fwd.f
dv/sva/lk_fwd_chk.sv
dv/unit/fwd_directed/tb.sv

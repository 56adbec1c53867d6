+incdir+rtl/include
+incdir+rtl/common
-f rtl/fwd/fwd.f
dv/sva/lk_fwd_chk.sv
dv/unit/fwd_ref/fwd_ref_pkg.sv
dv/unit/fwd_ref/tb.sv

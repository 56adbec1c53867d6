+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/unit/agu
-f rtl/agu/agu.f
dv/sva/lk_agu_chk.sv
dv/unit/agu/agu_ref_pkg.sv
dv/unit/agu/tb.sv

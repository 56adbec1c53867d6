+incdir+rtl/include
+incdir+rtl/common
-f rtl/sq/sq.f
dv/sva/lk_sq_chk.sv
dv/unit/lq/kill_split.sv
dv/unit/sq/tb.sv

+incdir+rtl/include
+incdir+rtl/common
-f rtl/alloc/alloc.f
dv/sva/lk_alloc_chk.sv
dv/unit/alloc/tb.sv

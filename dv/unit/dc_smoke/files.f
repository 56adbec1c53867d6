+incdir+rtl/include
+incdir+rtl/common
-f dv/macros/macros.f
-f rtl/dc/dc.f
dv/sva/lk_dc_chk.sv
dv/unit/dc_smoke/tb.sv

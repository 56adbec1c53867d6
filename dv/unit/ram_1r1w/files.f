+incdir+rtl/include
+incdir+rtl/common
-f dv/macros/macros.f
rtl/common/lk_ram_1r1w.v
dv/unit/ram_1r1w/tb.sv

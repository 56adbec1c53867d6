+incdir+rtl/include
+incdir+rtl/common
-f dv/macros/macros.f
rtl/common/lk_ram_sp.v
dv/unit/ram_sp/tb.sv

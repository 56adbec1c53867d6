+incdir+rtl/include
+incdir+rtl/common
-f rtl/dis/dis.f
dv/unit/dis_hold/tb.sv

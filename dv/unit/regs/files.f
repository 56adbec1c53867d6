+incdir+rtl/include
+incdir+rtl/common
-f rtl/regs.f
dv/unit/regs/tb.sv

+incdir+rtl/include
+incdir+rtl/common
+incdir+dv/unit/tlb_directed
-f rtl/tlb/tlb.f
dv/sva/lk_tlb_chk.sv
dv/unit/tlb_directed/tb.sv

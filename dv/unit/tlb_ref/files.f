+incdir+rtl/include
+incdir+rtl/common
-f rtl/tlb/tlb.f
dv/sva/lk_tlb_chk.sv
dv/unit/tlb_ref/tlb_ref_pkg.sv
dv/unit/tlb_ref/tb.sv

rtl/tlb/lk_tlb_entry.v
rtl/tlb/lk_tlb_port.v
rtl/tlb/lk_tlb_walk.v
rtl/tlb/lk_tlb_repl.v
rtl/tlb/lk_tlb.v

rtl/lk_regs.v

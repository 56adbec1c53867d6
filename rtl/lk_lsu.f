+incdir+rtl/include
+incdir+rtl/common
rtl/common/lk_reset_sync.v
rtl/lk_regs.v
rtl/lk_lsu.v

+incdir+rtl/include
+incdir+rtl/common
rtl/common/lk_reset_sync.v
dv/unit/reset_sync/tb.sv

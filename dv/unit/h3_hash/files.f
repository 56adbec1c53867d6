+incdir+rtl/include
+incdir+rtl/common
rtl/common/lk_h3_hash.v
dv/unit/h3_hash/tb.sv

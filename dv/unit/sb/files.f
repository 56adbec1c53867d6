+incdir+rtl/include
+incdir+rtl/common
-f rtl/sb/sb.f
dv/sva/lk_sb_chk.sv
dv/unit/sb/tb.sv

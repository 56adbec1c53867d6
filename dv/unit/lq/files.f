+incdir+rtl/include
+incdir+rtl/common
-f rtl/lq/lq.f
dv/sva/lk_lq_chk.sv
dv/unit/lq/kill_split.sv
dv/unit/lq/lq_model.sv
dv/unit/lq/tb.sv

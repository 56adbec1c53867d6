+incdir+rtl/include
+incdir+rtl/common
-f rtl/dis/dis.f
dv/sva/lk_dis_chk.sv
dv/unit/dis/dis_model.sv
dv/unit/dis/dis_ref.sv
dv/unit/dis/tb.sv

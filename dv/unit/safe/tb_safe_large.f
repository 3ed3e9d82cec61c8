+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/safe/hb_safe.v
dv/sva/hb_safe_chk.sv
dv/sva/hb_safe_bind.sv
dv/unit/safe/tb_safe.sv

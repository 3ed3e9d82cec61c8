+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/repair/hb_rchain.v
dv/sva/hb_rchain_chk.sv
dv/sva/hb_rchain_bind.sv
dv/unit/repair/tb_rchain.sv

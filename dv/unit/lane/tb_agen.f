+incdir+rtl/include
+incdir+rtl/cfg
+incdir+dv/unit/lane
rtl/lane/hb_addr_map.v
rtl/lane/hb_addr_scramble.v
rtl/lane/hb_agen.v
dv/unit/lane/tb_agen.sv

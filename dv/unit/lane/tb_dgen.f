+incdir+rtl/include
rtl/lane/hb_dgen.v
dv/unit/lane/tb_dgen.sv

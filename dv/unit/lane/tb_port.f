+incdir+rtl/include
rtl/lane/hb_port.v
dv/sva/hb_port_chk.sv
dv/unit/lane/tb_port_bind.sv
dv/unit/lane/tb_port.sv

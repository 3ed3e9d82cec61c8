+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/lib/hb_ram_flop.v
rtl/seq/hb_seq_rom.v
rtl/seq/hb_seq_lanes.v
rtl/seq/hb_seq.v
dv/sva/hb_seq_chk.sv
dv/sva/hb_seq_bind.sv
dv/unit/seq/tb_seq.sv

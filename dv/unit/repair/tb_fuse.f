+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/repair/hb_fuse.v
dv/sva/hb_fuse_chk.sv
dv/sva/hb_fuse_bind.sv
dv/unit/repair/tb_fuse.sv

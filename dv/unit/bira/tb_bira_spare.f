+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/bira/hb_bira_spare.v
dv/sva/hb_bira_spare_chk.sv
dv/sva/hb_bira_spare_bind.sv
dv/unit/bira/tb_bira_spare.sv

--timescale 1ns/1ps
+incdir+rtl/cfg/large
+incdir+rtl/include
+incdir+dv/unit/acc
rtl/lib/hb_sync.v
rtl/lib/hb_rst_sync.v
rtl/acc/hb_xing_tx.v
rtl/acc/hb_xing_rx.v
rtl/acc/hb_regs.v
rtl/acc/hb_tap.v
rtl/acc/hb_apb.v
rtl/acc/hb_acc.v
dv/sva/hb_apb_chk.sv
dv/sva/hb_xing_chk.sv
dv/sva/hb_acc_bind.sv
dv/unit/acc/tb_apb.sv

+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/sched/hb_sched_pack.v
rtl/sched/hb_sched_tally.v
rtl/sched/hb_sched_run.v
rtl/sched/hb_sched.v
dv/sva/hb_sched_chk.sv
dv/sva/hb_sched_bind.sv
dv/sva/hb_tally_chk.sv
dv/sva/hb_tally_bind.sv
dv/unit/sched/tb_sched.sv

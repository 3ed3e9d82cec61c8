# Proof of the scheduler's ownership, session and watchdog rules on the small build's
# memory table

[tasks]
small

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_sched_pack.v hb_sched_tally.v hb_sched_run.v hb_sched.v fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
../../../rtl/sched/hb_sched_pack.v
../../../rtl/sched/hb_sched_tally.v
../../../rtl/sched/hb_sched_run.v
../../../rtl/sched/hb_sched.v
../../../rtl/include/hb_defs.vh
fv_sched.sv
small: ../../../rtl/cfg/small/hb_cfg.vh

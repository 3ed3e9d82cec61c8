# Equivalence of hb_sched_pack with a fault of the mutation table, from reset on, small build,
# at its outputs as hb_sched reads them
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/sched/hb_sched_pack.v
rename hb_sched_pack hb_sched_pack_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/sched/hb_sched_pack.v
rename hb_sched_pack hb_sched_pack_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_sched_pack_miter.sv
prep -top fv_sched_pack_miter

[files]
{gold}/dv/equiv/fv_sched_pack_miter.sv

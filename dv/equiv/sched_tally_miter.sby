# Tally of the repair passes, clean against faulty, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# The clean copy is the run state machine with its own tally. The faulty tally is placed
# beside it with every input tied to the input of the same name of the clean tally, so both
# see what the state machine gives its tally, and the proof shows their outputs equal from
# reset on. The state machine's own inputs are free in every step. A faulty tally with equal
# outputs in every step would steer the state machine exactly as the clean one does, so the
# proof holds for any fault in hb_sched_tally.v.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/sched/hb_sched_tally.v
rename hb_sched_tally hb_sched_tally_gate
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/sched/hb_sched_tally.v {gold}/rtl/sched/hb_sched_run.v
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_sched_tally_miter.sv
hierarchy -top fv_sched_tally_miter
proc
flatten
cd fv_sched_tally_miter

# Inputs of the faulty tally
connect -nomap -set \gate.run_clear_p \gold.u_tally.run_clear_p
connect -nomap -set \gate.session_clear_p \gold.u_tally.session_clear_p
connect -nomap -set \gate.run_repair \gold.u_tally.run_repair
connect -nomap -set \gate.retest_start_p \gold.u_tally.retest_start_p
connect -nomap -set \gate.alloc_take_p \gold.u_tally.alloc_take_p
connect -nomap -set \gate.tally_reduce_p \gold.u_tally.tally_reduce_p
connect -nomap -set \gate.clean_end_p \gold.u_tally.clean_end_p
connect -nomap -set \gate.lane_act \gold.u_tally.lane_act
connect -nomap -set \gate.alloc_new \gold.u_tally.alloc_new
connect -nomap -set \gate.alloc_unrep \gold.u_tally.alloc_unrep
connect -nomap -set \gate.lane_bira_fail \gold.u_tally.lane_bira_fail
connect -nomap -set \gate.lane_bira_defer \gold.u_tally.lane_bira_defer

# Outputs of the clean tally
connect -nomap -set gold_pass_first \gold.u_tally.pass_first
connect -nomap -set gold_retest \gold.u_tally.tally_retest_q
connect -nomap -set gold_any_new \gold.u_tally.tally_any_new_q
connect -nomap -set gold_any_unrep \gold.u_tally.tally_any_unrep_q
connect -nomap -set gold_any_retest \gold.u_tally.tally_any_retest_q
connect -nomap -set gold_mem_unrep \gold.u_tally.mem_unrep_q
connect -nomap -set gold_mem_repaired \gold.u_tally.mem_repaired_q

# Free inputs of the state machine
setundef -undriven -anyseq
cd
prep -top fv_sched_tally_miter

[files]
{gold}/dv/equiv/fv_sched_tally_miter.sv

# Reset value of the lane's iteration register, clean against faulty, every lane of the small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# Valid for a fault in the reset value of lane_bc_iter_s0 alone, which fv_lane_cut.tcl
# confirms first. Within a cycle the register reaches only the address generator's issue
# register and the data generator's word register, on the two-port lanes also the partner's
# row and word and the decision whether a pair's secondary access happens, and the script
# fails if it reaches any other flop or a lane output. The faulty copy takes every other
# input of that logic from the clean copy, and the proof shows the listed registers and the
# decision equal in both copies at all times, so nothing the register reaches later can
# differ either.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/lane/hb_lane.v {gold}/rtl/lane/hb_agen.v {gold}/rtl/lane/hb_addr_map.v {gold}/rtl/lane/hb_addr_scramble.v {gold}/rtl/lane/hb_dgen.v {gold}/rtl/lane/hb_port.v {gold}/rtl/lane/hb_lane_port.v {gold}/rtl/lane/hb_safe_lane.v {gold}/rtl/lane/hb_cmp_lane.v {gold}/rtl/bira/hb_bira_lane.v {gold}/rtl/bira/hb_bira_lane_queue.v {gold}/rtl/bira/hb_bira_lane_pick.v {gold}/rtl/bira/hb_bira_lane_step.v {gold}/rtl/bira/hb_bira_word.v {gold}/rtl/bira/hb_bira_spare.v
rename hb_lane hb_lane_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/lane/hb_lane.v
rename hb_lane hb_lane_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_lane_pair.sv fv_lane_miter.sv
hierarchy -top fv_lane_miter
proc
tcl fv_lane_cut.tcl
prep -top fv_lane_miter
memory_map
opt -fast
techmap
opt -fast
setundef -zero

[files]
{gold}/dv/equiv/fv_lane_pair.sv
{gold}/dv/equiv/fv_lane_miter.sv
{gold}/dv/equiv/fv_lane_cut.tcl

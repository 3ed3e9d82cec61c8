# Reset value of a partner range flag of the address generator, clean against faulty
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# The flags are loaded in every cycle after reset, so only the first cycle can see a wrong
# reset value. The two copies share their inputs and nothing else, and every output is
# compared from reset on, on the two-port lanes 4 and 5 of the small build, the only lanes
# that have the flags. The proof therefore holds for a fault anywhere in the faulty copy of
# hb_agen.v that changes these lanes alone.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/lane/hb_agen.v {gold}/rtl/lane/hb_addr_map.v {gold}/rtl/lane/hb_addr_scramble.v
rename hb_agen hb_agen_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/lane/hb_agen.v
rename hb_agen hb_agen_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_agen_miter.sv
prep -top fv_agen_lanes
memory_map
opt -fast
techmap
opt -fast
setundef -zero

[files]
{gold}/dv/equiv/fv_agen_miter.sv

# Equivalence of hb_rchain with a fault of the mutation table, from reset on, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/repair/hb_rchain.v
rename hb_rchain hb_rchain_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/repair/hb_rchain.v
rename hb_rchain hb_rchain_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_rchain_miter.sv
prep -top fv_rchain_miter

[files]
{gold}/dv/equiv/fv_rchain_miter.sv

# Partner's data generator without neighborhood patterns, clean against faulty
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# Only the partner's word of a two-port lane is built with NPSF = 0, so the job compares
# that generator at the parameters of every two-port lane of the small, large and large8
# builds. The two copies share their inputs, which are otherwise free, and the words are
# compared from reset on.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include {gold}/rtl/lane/hb_dgen.v
rename hb_dgen hb_dgen_gold
read_verilog -I {gate}/rtl/include {gate}/rtl/lane/hb_dgen.v
rename hb_dgen hb_dgen_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_dgen_partner_lanes.sv
rename fv_dgen_partner_lanes fv_dgen_partner_small
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/large fv_dgen_partner_lanes.sv
rename fv_dgen_partner_lanes fv_dgen_partner_large
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/large8 fv_dgen_partner_lanes.sv
rename fv_dgen_partner_lanes fv_dgen_partner_large8
read_verilog -sv fv_dgen_partner_miter.sv
prep -top fv_dgen_partner_miter

[files]
{gold}/dv/equiv/fv_dgen_partner_lanes.sv
{gold}/dv/equiv/fv_dgen_partner_miter.sv

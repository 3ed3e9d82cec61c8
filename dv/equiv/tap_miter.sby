# Equivalence of hb_tap with a fault of the mutation table, from a TAP reset on
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
# TCK, trst_n and the far reset are free inputs, so both edges of TCK and the reset
# synchronizer's release are modelled.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include {gold}/rtl/acc/hb_tap.v
rename hb_tap hb_tap_gold
read_verilog -I {gate}/rtl/include {gate}/rtl/acc/hb_tap.v
rename hb_tap hb_tap_gate
read_verilog {gold}/rtl/lib/hb_sync.v {gold}/rtl/lib/hb_rst_sync.v {gold}/rtl/acc/hb_xing_tx.v
read_verilog -formal -I {gold}/rtl/include fv_tap_miter.sv
prep -top fv_tap_miter

[files]
{gold}/dv/equiv/fv_tap_miter.sv

# Reset value of fuse_readback_q, clean against faulty, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# The register is read only in ST_APP_CHK, and the one way into that state is ST_APP_CAP,
# which loads it. fv_fuse_pair.tcl compares every output and every other flop of the two
# copies in every step, and the register itself in ST_APP_CHK, so the property is inductive.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/repair/hb_fuse.v
rename hb_fuse hb_fuse_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/repair/hb_fuse.v
rename hb_fuse hb_fuse_gate
read_verilog -sv -I {gold}/rtl/include fv_fuse_miter.sv
tcl fv_fuse_pair.tcl {gold}/rtl/repair/hb_fuse.v fuse_readback_q ST_APP_CHK
prep -top fv_fuse_miter

[files]
{gold}/dv/equiv/fv_fuse_miter.sv
{gold}/dv/equiv/fv_fuse_pair.tcl

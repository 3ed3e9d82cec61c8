# Proof of the repair chain's control rules, shift counts and cycle bound on both builds by
# 3-induction

[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . hb_rchain.v fv_rchain.sv --top fv_rchain
prep -top fv_rchain

[files]
../../../rtl/repair/hb_rchain.v
../../../rtl/include/hb_defs.vh
fv_rchain.sv
small: ../../../rtl/cfg/small/hb_cfg.vh
large: ../../../rtl/cfg/large/hb_cfg.vh

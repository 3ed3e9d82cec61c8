# Proof of the repair chain's control rules on both builds

[tasks]
small
large

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_rchain.v fv_rchain.sv --top fv_rchain
prep -top fv_rchain

[files]
../../../rtl/repair/hb_rchain.v
../../../rtl/include/hb_defs.vh
fv_rchain.sv
small: ../../../rtl/cfg/small/hb_cfg.vh
large: ../../../rtl/cfg/large/hb_cfg.vh

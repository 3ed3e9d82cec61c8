# Proof of one crossing on two free clocks, with the resets held off after the first step
# (steady) and with either domain free to reset (resets)

[tasks]
steady
resets
hold

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
steady: read_slang -I . hb_sync.v hb_rst_sync.v hb_xing_tx.v hb_xing_rx.v fv_xing.sv --top fv_xing
resets: read_slang -I . -D FV_RESETS hb_sync.v hb_rst_sync.v hb_xing_tx.v hb_xing_rx.v fv_xing.sv --top fv_xing
hold: read_slang -I . -D FV_RESETS -D FV_RESET_HOLD=3 hb_sync.v hb_rst_sync.v hb_xing_tx.v hb_xing_rx.v fv_xing.sv --top fv_xing
prep -top fv_xing

[files]
../../../rtl/lib/hb_sync.v
../../../rtl/lib/hb_rst_sync.v
../../../rtl/acc/hb_xing_tx.v
../../../rtl/acc/hb_xing_rx.v
fv_xing.sv

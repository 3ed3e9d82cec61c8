# Proof of the memory port's functional-mode and window rules, at 3 address and 4 data bits,
# without stages (direct) and with two stages each way, read latency 2 and the other pin
# polarities (staged)

[tasks]
direct
staged

[options]
mode prove

[engines]
abc pdr

[script]
direct: read_slang -D FV_STAGES=0 -D FV_RLAT=1 -D FV_POL=1 hb_port.v fv_port.sv --top fv_port
staged: read_slang -D FV_STAGES=2 -D FV_RLAT=2 -D FV_POL=0 hb_port.v fv_port.sv --top fv_port
prep -top fv_port

[files]
../../../rtl/lane/hb_port.v
fv_port.sv

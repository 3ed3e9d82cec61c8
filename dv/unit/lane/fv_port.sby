# Proof of the memory port's functional-mode and window rules, at 3 address and 4 data bits,
# without stages (direct), with two stages each way, read latency 2 and the other pin
# polarities (staged), and on a two-port memory with one stage each way (twoport)

[tasks]
direct
staged
twoport

[options]
mode prove

[engines]
abc pdr

[script]
direct: read_slang -D FV_STAGES=0 -D FV_RLAT=1 -D FV_POL=1 -D FV_TWO_PORT=0 hb_port.v fv_port.sv --top fv_port
staged: read_slang -D FV_STAGES=2 -D FV_RLAT=2 -D FV_POL=0 -D FV_TWO_PORT=0 hb_port.v fv_port.sv --top fv_port
twoport: read_slang -D FV_STAGES=1 -D FV_RLAT=2 -D FV_POL=0 -D FV_TWO_PORT=1 hb_port.v fv_port.sv --top fv_port
prep -top fv_port

[files]
../../../rtl/lane/hb_port.v
fv_port.sv

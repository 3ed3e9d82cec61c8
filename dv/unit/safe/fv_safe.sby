# Proof of the in-field manager's window and grant timeout rules at two memories of four
# words

[tasks]
tiny

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_safe.v fv_safe.sv --top fv_safe
prep -top fv_safe

[files]
../../../rtl/safe/hb_safe.v
../../../rtl/include/hb_defs.vh
fv_safe.sv

[file hb_cfg.vh]
localparam integer HB_NMEM = 2;
localparam integer HB_DW_SUM = 7;
localparam [31:0] HB_MEM_DEPTH = {16'd4, 16'd4};
localparam [31:0] HB_MEM_WIDTH = {16'd4, 16'd3};
localparam [31:0] HB_MEM_DOFF = {16'd3, 16'd0};

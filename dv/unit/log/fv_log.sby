# Proof of the diagnosis log's store rules at two memories and four entries

[tasks]
tiny

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_log.v hb_ram_flop.v fv_log.sv --top fv_log
prep -top fv_log

[files]
../../../rtl/cmp/hb_log.v
../../../rtl/lib/hb_ram_flop.v
../../../rtl/include/hb_defs.vh
fv_log.sv

[file hb_cfg.vh]
localparam integer HB_NMEM = 2;
localparam integer HB_LOG_DEPTH = 4;
localparam integer HB_AW_SUM = 5;
localparam integer HB_DW_SUM = 8;
localparam [31:0] HB_MEM_AW = {16'd3, 16'd2};
localparam [31:0] HB_MEM_WIDTH = {16'd5, 16'd3};
localparam [31:0] HB_MEM_AOFF = {16'd2, 16'd0};
localparam [31:0] HB_MEM_DOFF = {16'd3, 16'd0};

# Proof of the early release bound on one memory of 64 words, the smallest depth the block
# takes, with the sequencer and the lane of that memory. 12-induction with the harness's lemmas.

[tasks]
rlat2

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . hb_ram_stub.v hb_seq_rom.v hb_seq_lanes.v hb_seq.v hb_agen.v hb_dgen.v hb_port.v hb_cmp_lane.v hb_lane_port.v hb_safe_lane.v hb_addr_map.v hb_addr_scramble.v hb_bira_word.v hb_bira_lane_queue.v hb_bira_lane_pick.v hb_bira_lane_step.v hb_bira_lane.v hb_bira_spare.v hb_lane.v hb_safe.v fv_release.sv --top fv_release
prep -top fv_release
techmap t:$shiftx
setundef -undriven -anyseq

[files]
../../../rtl/safe/hb_safe.v
../../../rtl/seq/hb_seq_lanes.v
../../../rtl/seq/hb_seq.v
../../../rtl/seq/hb_seq_rom.v
../../../rtl/lane/hb_lane.v
../../../rtl/lane/hb_agen.v
../../../rtl/lane/hb_dgen.v
../../../rtl/lane/hb_port.v
../../../rtl/lane/hb_cmp_lane.v
../../../rtl/lane/hb_lane_port.v
../../../rtl/lane/hb_safe_lane.v
../../../rtl/lane/hb_addr_map.v
../../../rtl/lane/hb_addr_scramble.v
../../../rtl/bira/hb_bira_word.v
../../../rtl/bira/hb_bira_lane_queue.v
../../../rtl/bira/hb_bira_lane_pick.v
../../../rtl/bira/hb_bira_lane_step.v
../../../rtl/bira/hb_bira_lane.v
../../../rtl/bira/hb_bira_spare.v
../../../rtl/include/hb_defs.vh
../../../rtl/include/hb_bira_params.vh
../../../rtl/include/hb_bira_funcs.vh
fv_release.sv

# The program store is replaced by a RAM whose read ports return any value in every cycle.
# In-field tests run from the ROM, so this only widens what the proof covers.
[file hb_ram_stub.v]
module hb_ram_flop (
    clk,
    ram_we,
    ram_waddr,
    ram_wdata,
    ram_wmask,
    ram_re_a,
    ram_raddr_a,
    ram_rdata_a,
    ram_re_b,
    ram_raddr_b,
    ram_rdata_b
);
  parameter integer WIDTH = 32;
  parameter integer DEPTH = 64;
  parameter integer AW = 6;
  input wire clk;
  input wire ram_we;
  input wire [AW-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire [WIDTH-1:0] ram_wmask;
  input wire ram_re_a;
  input wire [AW-1:0] ram_raddr_a;
  output wire [WIDTH-1:0] ram_rdata_a;
  input wire ram_re_b;
  input wire [AW-1:0] ram_raddr_b;
  output wire [WIDTH-1:0] ram_rdata_b;
endmodule

[file hb_cfg.vh]
localparam integer HB_BUILD_ID = 2;
localparam integer HB_NMEM = 1;
localparam integer HB_NGRP = 1;
localparam integer HB_SPARE_ROWS = 1;
localparam integer HB_SPARE_COLS = 0;
localparam integer HB_LOG_DEPTH = 8;
localparam integer HB_FUSE_WORDS = 32;
localparam integer HB_FUSE_AW = 5;
localparam integer HB_AW_SUM = 6;
localparam integer HB_DW_SUM = 8;
localparam integer HB_WAW_SUM = 0;
localparam [31:0] HB_TWO_PORT_MASK = 32'h00000000;
localparam integer HB_MAX_ROWS = 16;
localparam integer HB_MAX_WBG = 4;
localparam [15:0] HB_MEM_DEPTH = {16'd64};
localparam [15:0] HB_MEM_WIDTH = {16'd8};
localparam [15:0] HB_MEM_CMUX = {16'd4};
localparam [15:0] HB_MEM_ROWS = {16'd16};
localparam [15:0] HB_MEM_RLAT = {16'd2};
localparam [15:0] HB_MEM_STAGES = {16'd2};
localparam [15:0] HB_MEM_CE_POL = {16'd1};
localparam [15:0] HB_MEM_WE_POL = {16'd1};
localparam [15:0] HB_MEM_MASK_POL = {16'd1};
localparam [15:0] HB_MEM_LAYOUT = {16'd0};
localparam [15:0] HB_MEM_TWIST = {16'd0};
localparam [15:0] HB_MEM_GROUP = {16'd0};
localparam [15:0] HB_MEM_WEIGHT = {16'd1};
localparam [15:0] HB_MEM_AW = {16'd6};
localparam [15:0] HB_MEM_RAW = {16'd4};
localparam [15:0] HB_MEM_CAW = {16'd2};
localparam [15:0] HB_MEM_BW = {16'd3};
localparam [15:0] HB_MEM_WBG = {16'd4};
localparam [15:0] HB_MEM_AOFF = {16'd0};
localparam [15:0] HB_MEM_DOFF = {16'd0};
localparam [15:0] HB_MEM_PORTS = {16'd1};
localparam [15:0] HB_MEM_WAOFF = {16'd0};
localparam [63:0] HB_MEM_APERM = {64'hFEDCBA9876543210};
localparam [15:0] HB_MEM_AINV = {16'd0};
localparam [31:0] HB_GROUP_MASK = {32'd1};

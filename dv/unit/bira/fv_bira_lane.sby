# Proof of the lane analysis queue and hold at one spare row, one spare column and a
# four-bit memory of four rows

[tasks]
tiny

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_bira_word.v hb_bira_lane_queue.v hb_bira_lane_pick.v hb_bira_lane_step.v hb_bira_lane.v fv_bira_lane.sv --top fv_bira_lane
prep -top fv_bira_lane

[files]
../../../rtl/bira/hb_bira_word.v
../../../rtl/bira/hb_bira_lane_queue.v
../../../rtl/bira/hb_bira_lane_pick.v
../../../rtl/bira/hb_bira_lane_step.v
../../../rtl/bira/hb_bira_lane.v
../../../rtl/include/hb_defs.vh
../../../rtl/include/hb_bira_params.vh
../../../rtl/include/hb_bira_funcs.vh
fv_bira_lane.sv

[file hb_cfg.vh]
localparam integer HB_NMEM = 1;
localparam integer HB_SPARE_ROWS = 1;
localparam integer HB_SPARE_COLS = 1;
localparam [15:0] HB_MEM_RAW = 16'd2;
localparam [15:0] HB_MEM_CAW = 16'd0;
localparam [15:0] HB_MEM_AW = 16'd2;
localparam [15:0] HB_MEM_WIDTH = 16'd4;
localparam [15:0] HB_MEM_BW = 16'd2;
localparam [15:0] HB_MEM_STAGES = 16'd0;
localparam [15:0] HB_MEM_RLAT = 16'd1;

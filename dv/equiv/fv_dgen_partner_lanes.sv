// Clean and faulty partner generator of every two-port lane of one build
module fv_dgen_partner_lanes (
    clk,
    rst_n,
    check,
    agen_load_s0,
    agen_row_s0,
    agen_col_s0,
    agen_inv_s0,
    lane_bc_bg_s0,
    lane_bc_iter_s0
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  // Slices per lane, wide enough for every memory and build
  localparam integer LANES = 32;
  localparam integer ROW_SLICE = 16;
  localparam integer COL_SLICE = 4;

  input wire clk;
  input wire rst_n;
  input wire check;
  input wire [LANES-1:0] agen_load_s0;
  input wire [LANES*ROW_SLICE-1:0] agen_row_s0;
  input wire [LANES*COL_SLICE-1:0] agen_col_s0;
  input wire [LANES-1:0] agen_inv_s0;
  input wire [LANES*HB_EL_BG_W-1:0] lane_bc_bg_s0;
  input wire [LANES*16-1:0] lane_bc_iter_s0;

  genvar lane;
  generate
    for (lane = 0; lane < HB_NMEM; lane = lane + 1) begin : g_lane
      localparam integer DW = HB_MEM_WIDTH[16*lane+:16];
      localparam integer CMUX = HB_MEM_CMUX[16*lane+:16];
      localparam integer RAW = HB_MEM_RAW[16*lane+:16];
      localparam integer CAW = HB_MEM_CAW[16*lane+:16];
      localparam integer LAYOUT = HB_MEM_LAYOUT[16*lane+:16];
      localparam integer TWIST = HB_MEM_TWIST[16*lane+:16];
      localparam integer COL_W = (CAW > 0) ? CAW : 1;

      if (HB_MEM_PORTS[16*lane+:16] == 2) begin : g_two
        wire [DW-1:0] gold_data;
        wire [DW-1:0] gate_data;

        hb_dgen_gold #(
            .DW    (DW),
            .CMUX  (CMUX),
            .RAW   (RAW),
            .COL_W (COL_W),
            .LAYOUT(LAYOUT),
            .TWIST (TWIST),
            .NPSF  (0)
        ) gold (
            .clk(clk),
            .rst_n(rst_n),
            .agen_load_s0(agen_load_s0[lane]),
            .agen_row_s0(agen_row_s0[ROW_SLICE*lane+:RAW]),
            .agen_col_s0(agen_col_s0[COL_SLICE*lane+:COL_W]),
            .agen_inv_s0(agen_inv_s0[lane]),
            .lane_bc_bg_s0(lane_bc_bg_s0[HB_EL_BG_W*lane+:HB_EL_BG_W]),
            .lane_bc_iter_s0(lane_bc_iter_s0[16*lane+:16]),
            .dgen_data_s1(gold_data)
        );

        hb_dgen_gate #(
            .DW    (DW),
            .CMUX  (CMUX),
            .RAW   (RAW),
            .COL_W (COL_W),
            .LAYOUT(LAYOUT),
            .TWIST (TWIST),
            .NPSF  (0)
        ) gate (
            .clk(clk),
            .rst_n(rst_n),
            .agen_load_s0(agen_load_s0[lane]),
            .agen_row_s0(agen_row_s0[ROW_SLICE*lane+:RAW]),
            .agen_col_s0(agen_col_s0[COL_SLICE*lane+:COL_W]),
            .agen_inv_s0(agen_inv_s0[lane]),
            .lane_bc_bg_s0(lane_bc_bg_s0[HB_EL_BG_W*lane+:HB_EL_BG_W]),
            .lane_bc_iter_s0(lane_bc_iter_s0[16*lane+:16]),
            .dgen_data_s1(gate_data)
        );

        always @(*) if (check) assert (gold_data == gate_data);
      end
    end
  endgenerate

endmodule

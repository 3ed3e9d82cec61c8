// Data generator of every lane at its build's parameters, each with inputs of its own, as a
// top for equivalence runs
module hb_dgen_lanes (
    clk,
    rst_n,
    agen_load_s0,
    agen_row_s0,
    agen_col_s0,
    agen_inv_s0,
    lane_bc_bg_s0,
    lane_bc_iter_s0,
    dgen_data_s1
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;

  // Fixed slices per lane, wide enough for every memory of the table
  localparam integer ROW_SLICE = 16;
  localparam integer COL_SLICE = 4;
  localparam integer DATA_SLICE = 72;

  input wire clk;
  input wire rst_n;
  input wire [NM-1:0] agen_load_s0;
  input wire [NM*ROW_SLICE-1:0] agen_row_s0;
  input wire [NM*COL_SLICE-1:0] agen_col_s0;
  input wire [NM-1:0] agen_inv_s0;
  input wire [NM*HB_EL_BG_W-1:0] lane_bc_bg_s0;
  input wire [NM*16-1:0] lane_bc_iter_s0;
  output wire [NM*DATA_SLICE-1:0] dgen_data_s1;

  genvar lane;
  generate
    for (lane = 0; lane < NM; lane = lane + 1) begin : g_lane
      localparam integer DW = HB_MEM_WIDTH[16*lane+:16];
      localparam integer CMUX = HB_MEM_CMUX[16*lane+:16];
      localparam integer RAW = HB_MEM_RAW[16*lane+:16];
      localparam integer CAW = HB_MEM_CAW[16*lane+:16];
      localparam integer LAYOUT = HB_MEM_LAYOUT[16*lane+:16];
      localparam integer TWIST = HB_MEM_TWIST[16*lane+:16];
      localparam integer COL_W = (CAW > 0) ? CAW : 1;

      hb_dgen #(
          .DW    (DW),
          .CMUX  (CMUX),
          .RAW   (RAW),
          .COL_W (COL_W),
          .LAYOUT(LAYOUT),
          .TWIST (TWIST)
      ) u_dgen (
          .clk(clk),
          .rst_n(rst_n),
          .agen_load_s0(agen_load_s0[lane]),
          .agen_row_s0(agen_row_s0[ROW_SLICE*lane+:RAW]),
          .agen_col_s0(agen_col_s0[COL_SLICE*lane+:COL_W]),
          .agen_inv_s0(agen_inv_s0[lane]),
          .lane_bc_bg_s0(lane_bc_bg_s0[HB_EL_BG_W*lane+:HB_EL_BG_W]),
          .lane_bc_iter_s0(lane_bc_iter_s0[16*lane+:16]),
          .dgen_data_s1(dgen_data_s1[DATA_SLICE*lane+:DW])
      );

      if (DW < DATA_SLICE) begin : g_pad
        assign dgen_data_s1[DATA_SLICE*lane+DW+:DATA_SLICE-DW] = {(DATA_SLICE - DW) {1'b0}};
      end
    end
  endgenerate

endmodule

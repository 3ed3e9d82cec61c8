// Partner generators of the small, large and large8 builds, clean against faulty, from reset on
module fv_dgen_partner_miter (
    clk,
    rst_n,
    agen_load_s0,
    agen_row_s0,
    agen_col_s0,
    agen_inv_s0,
    lane_bc_bg_s0,
    lane_bc_iter_s0
);
  localparam integer LANES = 32;
  localparam integer BG_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] agen_load_s0;
  input wire [LANES*16-1:0] agen_row_s0;
  input wire [LANES*4-1:0] agen_col_s0;
  input wire [LANES-1:0] agen_inv_s0;
  input wire [LANES*BG_W-1:0] lane_bc_bg_s0;
  input wire [LANES*16-1:0] lane_bc_iter_s0;

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  fv_dgen_partner_small build_small (
      .clk(clk),
      .rst_n(rst_n),
      .check(!fv_first),
      .agen_load_s0(agen_load_s0),
      .agen_row_s0(agen_row_s0),
      .agen_col_s0(agen_col_s0),
      .agen_inv_s0(agen_inv_s0),
      .lane_bc_bg_s0(lane_bc_bg_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0)
  );

  fv_dgen_partner_large build_large (
      .clk(clk),
      .rst_n(rst_n),
      .check(!fv_first),
      .agen_load_s0(agen_load_s0),
      .agen_row_s0(agen_row_s0),
      .agen_col_s0(agen_col_s0),
      .agen_inv_s0(agen_inv_s0),
      .lane_bc_bg_s0(lane_bc_bg_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0)
  );

  fv_dgen_partner_large8 build_large8 (
      .clk(clk),
      .rst_n(rst_n),
      .check(!fv_first),
      .agen_load_s0(agen_load_s0),
      .agen_row_s0(agen_row_s0),
      .agen_col_s0(agen_col_s0),
      .agen_inv_s0(agen_inv_s0),
      .lane_bc_bg_s0(lane_bc_bg_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0)
  );

endmodule

// Clean and faulty address generator of a two-port lane, from reset on
module fv_agen_miter (
    clk,
    rst_n,
    lane_bc_start_s0,
    lane_bc_tag_s0,
    lane_bc_abort_s0,
    lane_act_s0,
    lane_bc_ops_s0,
    lane_bc_nops_s0,
    lane_bc_pair_s0,
    lane_bc_dir_s0,
    lane_bc_order_s0,
    lane_bc_amode_s0,
    lane_bc_hammer_s0,
    lane_bc_iter_s0,
    lane_bc_has_below_s0,
    lane_bc_has_above_s0,
    lane_bc_past_rows_s0,
    lane_bc_skip_s0,
    lane_log_live_s0,
    lane_credit_free_s0,
    lane_credit_ret_s0,
    lane_credit_clean,
    lane_credit_drop,
    lane_bira_hold
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  // Lane of the build
  parameter integer LANE = 4;

  localparam integer ROWS = HB_MEM_ROWS[16*LANE+:16];
  localparam integer CMUX = HB_MEM_CMUX[16*LANE+:16];
  localparam integer RAW = HB_MEM_RAW[16*LANE+:16];
  localparam integer CAW = HB_MEM_CAW[16*LANE+:16];
  localparam integer AW = HB_MEM_AW[16*LANE+:16];
  localparam integer RLAT = HB_MEM_RLAT[16*LANE+:16];
  localparam [63:0] APERM = HB_MEM_APERM[64*LANE+:64];
  localparam [15:0] AINV = HB_MEM_AINV[16*LANE+:16];
  localparam integer COUNT_W = 16;
  localparam integer CREDIT_W = HB_LS_COUNT_W;
  localparam integer COL_W = (CAW > 0) ? CAW : 1;

  input wire clk;
  input wire rst_n;
  input wire lane_bc_start_s0;
  input wire lane_bc_tag_s0;
  input wire lane_bc_abort_s0;
  input wire lane_act_s0;
  input wire [HB_EL_OPS_W-1:0] lane_bc_ops_s0;
  input wire [HB_EL_NOPS_W-1:0] lane_bc_nops_s0;
  input wire [HB_PAIR_W-1:0] lane_bc_pair_s0;
  input wire lane_bc_dir_s0;
  input wire lane_bc_order_s0;
  input wire [HB_EL_AMODE_W-1:0] lane_bc_amode_s0;
  input wire [COUNT_W-1:0] lane_bc_hammer_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  input wire lane_bc_has_below_s0;
  input wire lane_bc_has_above_s0;
  input wire lane_bc_past_rows_s0;
  input wire lane_bc_skip_s0;
  input wire lane_log_live_s0;
  input wire [CREDIT_W-1:0] lane_credit_free_s0;
  input wire lane_credit_ret_s0;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_bira_hold;

  wire gold_valid_s1;
  wire gold_rd_s1;
  wire gold_wr_s1;
  wire gold_cw_s1;
  wire gold_inv_s1;
  wire [HB_EL_NOPS_W-1:0] gold_op_s1;
  wire [RAW-1:0] gold_row_s1;
  wire [COL_W-1:0] gold_col_s1;
  wire [AW-1:0] gold_addr_s1;
  wire gold_pair_s1;
  wire gold_pform_s1;
  wire [AW-1:0] gold_paddr_s1;
  wire gold_load_s0;
  wire [RAW-1:0] gold_row_s0;
  wire [COL_W-1:0] gold_col_s0;
  wire gold_inv_s0;
  wire [RAW-1:0] gold_prow_s0;
  wire [COL_W-1:0] gold_pcol_s0;
  wire gold_pinv_s0;
  wire gold_busy;
  wire gold_tag;
  wire gold_hold;
  wire gold_read_p;
  wire gold_begin_p;
  wire gold_end_p;
  wire gold_stop_p;
  wire [RAW-1:0] gold_row_pos;
  wire [COL_W-1:0] gold_col_pos;

  wire gate_valid_s1;
  wire gate_rd_s1;
  wire gate_wr_s1;
  wire gate_cw_s1;
  wire gate_inv_s1;
  wire [HB_EL_NOPS_W-1:0] gate_op_s1;
  wire [RAW-1:0] gate_row_s1;
  wire [COL_W-1:0] gate_col_s1;
  wire [AW-1:0] gate_addr_s1;
  wire gate_pair_s1;
  wire gate_pform_s1;
  wire [AW-1:0] gate_paddr_s1;
  wire gate_load_s0;
  wire [RAW-1:0] gate_row_s0;
  wire [COL_W-1:0] gate_col_s0;
  wire gate_inv_s0;
  wire [RAW-1:0] gate_prow_s0;
  wire [COL_W-1:0] gate_pcol_s0;
  wire gate_pinv_s0;
  wire gate_busy;
  wire gate_tag;
  wire gate_hold;
  wire gate_read_p;
  wire gate_begin_p;
  wire gate_end_p;
  wire gate_stop_p;
  wire [RAW-1:0] gate_row_pos;
  wire [COL_W-1:0] gate_col_pos;

  hb_agen_gold #(
      .ROWS(ROWS),
      .CMUX(CMUX),
      .RAW(RAW),
      .CAW(CAW),
      .AW(AW),
      .RLAT(RLAT),
      .TWO_PORT(1),
      .APERM(APERM),
      .AINV(AINV)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(lane_bc_start_s0),
      .lane_bc_tag_s0(lane_bc_tag_s0),
      .lane_bc_abort_s0(lane_bc_abort_s0),
      .lane_act_s0(lane_act_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_bc_nops_s0(lane_bc_nops_s0),
      .lane_bc_pair_s0(lane_bc_pair_s0),
      .lane_bc_dir_s0(lane_bc_dir_s0),
      .lane_bc_order_s0(lane_bc_order_s0),
      .lane_bc_amode_s0(lane_bc_amode_s0),
      .lane_bc_hammer_s0(lane_bc_hammer_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .lane_bc_has_below_s0(lane_bc_has_below_s0),
      .lane_bc_has_above_s0(lane_bc_has_above_s0),
      .lane_bc_past_rows_s0(lane_bc_past_rows_s0),
      .lane_bc_skip_s0(lane_bc_skip_s0),
      .lane_log_live_s0(lane_log_live_s0),
      .lane_credit_free_s0(lane_credit_free_s0),
      .lane_credit_ret_s0(lane_credit_ret_s0),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_bira_hold(lane_bira_hold),
      .agen_valid_s1(gold_valid_s1),
      .agen_rd_s1(gold_rd_s1),
      .agen_wr_s1(gold_wr_s1),
      .agen_cw_s1(gold_cw_s1),
      .agen_inv_s1(gold_inv_s1),
      .agen_op_s1(gold_op_s1),
      .agen_row_s1(gold_row_s1),
      .agen_col_s1(gold_col_s1),
      .agen_addr_s1(gold_addr_s1),
      .agen_pair_s1(gold_pair_s1),
      .agen_pform_s1(gold_pform_s1),
      .agen_paddr_s1(gold_paddr_s1),
      .agen_load_s0(gold_load_s0),
      .agen_row_s0(gold_row_s0),
      .agen_col_s0(gold_col_s0),
      .agen_inv_s0(gold_inv_s0),
      .agen_prow_s0(gold_prow_s0),
      .agen_pcol_s0(gold_pcol_s0),
      .agen_pinv_s0(gold_pinv_s0),
      .agen_busy(gold_busy),
      .agen_tag(gold_tag),
      .agen_hold(gold_hold),
      .agen_read_p(gold_read_p),
      .agen_begin_p(gold_begin_p),
      .agen_end_p(gold_end_p),
      .agen_stop_p(gold_stop_p),
      .agen_row_pos(gold_row_pos),
      .agen_col_pos(gold_col_pos)
  );

  hb_agen_gate #(
      .ROWS(ROWS),
      .CMUX(CMUX),
      .RAW(RAW),
      .CAW(CAW),
      .AW(AW),
      .RLAT(RLAT),
      .TWO_PORT(1),
      .APERM(APERM),
      .AINV(AINV)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(lane_bc_start_s0),
      .lane_bc_tag_s0(lane_bc_tag_s0),
      .lane_bc_abort_s0(lane_bc_abort_s0),
      .lane_act_s0(lane_act_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_bc_nops_s0(lane_bc_nops_s0),
      .lane_bc_pair_s0(lane_bc_pair_s0),
      .lane_bc_dir_s0(lane_bc_dir_s0),
      .lane_bc_order_s0(lane_bc_order_s0),
      .lane_bc_amode_s0(lane_bc_amode_s0),
      .lane_bc_hammer_s0(lane_bc_hammer_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .lane_bc_has_below_s0(lane_bc_has_below_s0),
      .lane_bc_has_above_s0(lane_bc_has_above_s0),
      .lane_bc_past_rows_s0(lane_bc_past_rows_s0),
      .lane_bc_skip_s0(lane_bc_skip_s0),
      .lane_log_live_s0(lane_log_live_s0),
      .lane_credit_free_s0(lane_credit_free_s0),
      .lane_credit_ret_s0(lane_credit_ret_s0),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_bira_hold(lane_bira_hold),
      .agen_valid_s1(gate_valid_s1),
      .agen_rd_s1(gate_rd_s1),
      .agen_wr_s1(gate_wr_s1),
      .agen_cw_s1(gate_cw_s1),
      .agen_inv_s1(gate_inv_s1),
      .agen_op_s1(gate_op_s1),
      .agen_row_s1(gate_row_s1),
      .agen_col_s1(gate_col_s1),
      .agen_addr_s1(gate_addr_s1),
      .agen_pair_s1(gate_pair_s1),
      .agen_pform_s1(gate_pform_s1),
      .agen_paddr_s1(gate_paddr_s1),
      .agen_load_s0(gate_load_s0),
      .agen_row_s0(gate_row_s0),
      .agen_col_s0(gate_col_s0),
      .agen_inv_s0(gate_inv_s0),
      .agen_prow_s0(gate_prow_s0),
      .agen_pcol_s0(gate_pcol_s0),
      .agen_pinv_s0(gate_pinv_s0),
      .agen_busy(gate_busy),
      .agen_tag(gate_tag),
      .agen_hold(gate_hold),
      .agen_read_p(gate_read_p),
      .agen_begin_p(gate_begin_p),
      .agen_end_p(gate_end_p),
      .agen_stop_p(gate_stop_p),
      .agen_row_pos(gate_row_pos),
      .agen_col_pos(gate_col_pos)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  wire gold_equal_gate = {
      gold_valid_s1, gold_rd_s1, gold_wr_s1, gold_cw_s1, gold_inv_s1, gold_op_s1, gold_row_s1,
      gold_col_s1, gold_addr_s1, gold_pair_s1, gold_pform_s1, gold_paddr_s1, gold_load_s0,
      gold_row_s0, gold_col_s0, gold_inv_s0, gold_prow_s0, gold_pcol_s0, gold_pinv_s0, gold_busy,
      gold_tag, gold_hold, gold_read_p, gold_begin_p, gold_end_p, gold_stop_p, gold_row_pos,
      gold_col_pos
  } == {
      gate_valid_s1, gate_rd_s1, gate_wr_s1, gate_cw_s1, gate_inv_s1, gate_op_s1, gate_row_s1,
      gate_col_s1, gate_addr_s1, gate_pair_s1, gate_pform_s1, gate_paddr_s1, gate_load_s0,
      gate_row_s0, gate_col_s0, gate_inv_s0, gate_prow_s0, gate_pcol_s0, gate_pinv_s0, gate_busy,
      gate_tag, gate_hold, gate_read_p, gate_begin_p, gate_end_p, gate_stop_p, gate_row_pos,
      gate_col_pos
  };

  always @(*) if (!fv_first) assert (gold_equal_gate);

endmodule

// Both two-port lanes of the small build, on the same inputs
module fv_agen_lanes (
    clk,
    rst_n,
    lane_bc_start_s0,
    lane_bc_tag_s0,
    lane_bc_abort_s0,
    lane_act_s0,
    lane_bc_ops_s0,
    lane_bc_nops_s0,
    lane_bc_pair_s0,
    lane_bc_dir_s0,
    lane_bc_order_s0,
    lane_bc_amode_s0,
    lane_bc_hammer_s0,
    lane_bc_iter_s0,
    lane_bc_has_below_s0,
    lane_bc_has_above_s0,
    lane_bc_past_rows_s0,
    lane_bc_skip_s0,
    lane_log_live_s0,
    lane_credit_free_s0,
    lane_credit_ret_s0,
    lane_credit_clean,
    lane_credit_drop,
    lane_bira_hold
);
  `include "hb_defs.vh"

  localparam integer COUNT_W = 16;
  localparam integer CREDIT_W = HB_LS_COUNT_W;

  input wire clk;
  input wire rst_n;
  input wire lane_bc_start_s0;
  input wire lane_bc_tag_s0;
  input wire lane_bc_abort_s0;
  input wire lane_act_s0;
  input wire [HB_EL_OPS_W-1:0] lane_bc_ops_s0;
  input wire [HB_EL_NOPS_W-1:0] lane_bc_nops_s0;
  input wire [HB_PAIR_W-1:0] lane_bc_pair_s0;
  input wire lane_bc_dir_s0;
  input wire lane_bc_order_s0;
  input wire [HB_EL_AMODE_W-1:0] lane_bc_amode_s0;
  input wire [COUNT_W-1:0] lane_bc_hammer_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  input wire lane_bc_has_below_s0;
  input wire lane_bc_has_above_s0;
  input wire lane_bc_past_rows_s0;
  input wire lane_bc_skip_s0;
  input wire lane_log_live_s0;
  input wire [CREDIT_W-1:0] lane_credit_free_s0;
  input wire lane_credit_ret_s0;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_bira_hold;

  fv_agen_miter #(
      .LANE(4)
  ) lane_4 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(lane_bc_start_s0),
      .lane_bc_tag_s0(lane_bc_tag_s0),
      .lane_bc_abort_s0(lane_bc_abort_s0),
      .lane_act_s0(lane_act_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_bc_nops_s0(lane_bc_nops_s0),
      .lane_bc_pair_s0(lane_bc_pair_s0),
      .lane_bc_dir_s0(lane_bc_dir_s0),
      .lane_bc_order_s0(lane_bc_order_s0),
      .lane_bc_amode_s0(lane_bc_amode_s0),
      .lane_bc_hammer_s0(lane_bc_hammer_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .lane_bc_has_below_s0(lane_bc_has_below_s0),
      .lane_bc_has_above_s0(lane_bc_has_above_s0),
      .lane_bc_past_rows_s0(lane_bc_past_rows_s0),
      .lane_bc_skip_s0(lane_bc_skip_s0),
      .lane_log_live_s0(lane_log_live_s0),
      .lane_credit_free_s0(lane_credit_free_s0),
      .lane_credit_ret_s0(lane_credit_ret_s0),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_bira_hold(lane_bira_hold)
  );

  fv_agen_miter #(
      .LANE(5)
  ) lane_5 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(lane_bc_start_s0),
      .lane_bc_tag_s0(lane_bc_tag_s0),
      .lane_bc_abort_s0(lane_bc_abort_s0),
      .lane_act_s0(lane_act_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_bc_nops_s0(lane_bc_nops_s0),
      .lane_bc_pair_s0(lane_bc_pair_s0),
      .lane_bc_dir_s0(lane_bc_dir_s0),
      .lane_bc_order_s0(lane_bc_order_s0),
      .lane_bc_amode_s0(lane_bc_amode_s0),
      .lane_bc_hammer_s0(lane_bc_hammer_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .lane_bc_has_below_s0(lane_bc_has_below_s0),
      .lane_bc_has_above_s0(lane_bc_has_above_s0),
      .lane_bc_past_rows_s0(lane_bc_past_rows_s0),
      .lane_bc_skip_s0(lane_bc_skip_s0),
      .lane_log_live_s0(lane_log_live_s0),
      .lane_credit_free_s0(lane_credit_free_s0),
      .lane_credit_ret_s0(lane_credit_ret_s0),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_bira_hold(lane_bira_hold)
  );

endmodule

// One address generator and its checker per memory of the included table
logic [HB_NMEM-1:0] lane_done;
assign all_done = &lane_done;

for (genvar lane = 0; lane < HB_NMEM; lane++) begin : g_lane
  localparam int ROWS = HB_MEM_ROWS[16*lane+:16];
  localparam int CMUX = HB_MEM_CMUX[16*lane+:16];
  localparam int RAW = HB_MEM_RAW[16*lane+:16];
  localparam int CAW = HB_MEM_CAW[16*lane+:16];
  localparam int AW = HB_MEM_AW[16*lane+:16];
  localparam int WBG = HB_MEM_WBG[16*lane+:16];
  localparam int RLAT = HB_MEM_RLAT[16*lane+:16];
  localparam logic [63:0] APERM = HB_MEM_APERM[64*lane+:64];
  localparam logic [15:0] AINV = HB_MEM_AINV[16*lane+:16];
  localparam int COL_W = (CAW > 0) ? CAW : 1;

  logic valid_s1;
  logic rd_s1;
  logic wr_s1;
  logic cw_s1;
  logic inv_s1;
  logic [RAW-1:0] row_s1;
  logic [COL_W-1:0] col_s1;
  logic [AW-1:0] addr_s1;
  logic busy;
  logic agen_tag;
  logic skip;

  // Own bound against the shared bound code
  assign skip = ((bound == 2'd1) && (int'(iter) >= ROWS)) || ((bound == 2'd2) && (int'(iter) >= WBG));

  hb_agen #(
      .ROWS (ROWS),
      .CMUX (CMUX),
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .RLAT (RLAT),
      .APERM(APERM),
      .AINV (AINV)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(start),
      .lane_bc_tag_s0(tag),
      .lane_bc_abort_s0(abort),
      .lane_act_s0(act),
      .lane_bc_ops_s0(ops),
      .lane_bc_nops_s0(nops),
      .lane_bc_dir_s0(dir),
      .lane_bc_order_s0(order),
      .lane_bc_amode_s0(amode),
      .lane_bc_hammer_s0(hammer),
      .lane_bc_iter_s0(iter),
      .lane_bc_skip_s0(skip),
      .lane_log_live_s0(1'b0),
      .lane_credit_free_s0('0),
      .lane_credit_ret_s0(1'b0),
      .lane_credit_clean(1'b0),
      .lane_credit_drop(1'b0),
      .agen_valid_s1(valid_s1),
      .agen_rd_s1(rd_s1),
      .agen_wr_s1(wr_s1),
      .agen_cw_s1(cw_s1),
      .agen_inv_s1(inv_s1),
      .agen_row_s1(row_s1),
      .agen_col_s1(col_s1),
      .agen_addr_s1(addr_s1),
      .agen_busy(busy),
      .agen_tag(agen_tag),
      .agen_hold()
  );

  tb_agen_check #(
      .LABEL(100 * BUILD + lane),
      .ROWS (ROWS),
      .CMUX (CMUX),
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .WBG  (WBG),
      .RLAT (RLAT),
      .APERM(APERM),
      .AINV (AINV)
  ) u_check (
      .clk(clk),
      .start(start),
      .tag(tag),
      .abort(abort),
      .act(act),
      .ops(ops),
      .nops(nops),
      .dir(dir),
      .order(order),
      .amode(amode),
      .hammer(hammer),
      .iter(iter),
      .bound(bound),
      .valid_s1(valid_s1),
      .rd_s1(rd_s1),
      .wr_s1(wr_s1),
      .cw_s1(cw_s1),
      .inv_s1(inv_s1),
      .row_s1(16'(row_s1)),
      .col_s1(16'(col_s1)),
      .addr_s1(addr_s1),
      .busy(busy),
      .agen_tag(agen_tag)
  );

  assign lane_done[lane] = (agen_tag == tag) && !busy && !start;
end

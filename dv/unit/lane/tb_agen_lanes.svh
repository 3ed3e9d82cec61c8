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
  localparam int TWO_PORT = HB_MEM_PORTS[16*lane+:16] - 1;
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
  logic pair_s1;
  logic pform_s1;
  logic [AW-1:0] paddr_s1;
  logic read_p;
  logic busy;
  logic agen_tag;
  logic agen_hold;
  logic hold;
  logic credit_ret;
  logic credit_clean;
  logic credit_drop;
  logic skip;
  logic load_s0;
  logic [RAW-1:0] row_s0;
  logic [COL_W-1:0] col_s0;
  logic inv_s0;
  logic [RAW-1:0] prow_s0;
  logic [COL_W-1:0] pcol_s0;
  logic pinv_s0;
  logic load_q = 1'b0;
  logic [RAW-1:0] row_q;
  logic [COL_W-1:0] col_q;
  logic inv_q;
  logic [RAW-1:0] prow_q;
  logic [COL_W-1:0] pcol_q;
  logic pinv_q;

  // Target wordline against the rows, as the lane registers it with the element
  logic has_below;
  logic has_above;
  logic past_rows;
  assign has_below = iter != 16'd0;
  assign has_above = int'(iter) + 1 < ROWS;
  assign past_rows = int'(iter) >= ROWS;

  // Own bound against the shared bound code
  assign skip = ((bound == 2'd1) && (int'(iter) >= ROWS)) || ((bound == 2'd2) && (int'(iter) >= WBG));

  hb_agen #(
      .ROWS (ROWS),
      .CMUX (CMUX),
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .RLAT (RLAT),
      .TWO_PORT(TWO_PORT),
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
      .lane_bc_pair_s0(pair),
      .lane_bc_dir_s0(dir),
      .lane_bc_order_s0(order),
      .lane_bc_amode_s0(amode),
      .lane_bc_hammer_s0(hammer),
      .lane_bc_iter_s0(iter),
      .lane_bc_has_below_s0(has_below),
      .lane_bc_has_above_s0(has_above),
      .lane_bc_past_rows_s0(past_rows),
      .lane_bc_skip_s0(skip),
      .lane_log_live_s0(log_live),
      .lane_credit_free_s0(credit_free),
      .lane_credit_ret_s0(credit_ret),
      .lane_credit_clean(credit_clean),
      .lane_credit_drop(credit_drop),
      .lane_bira_hold(hold),
      .agen_valid_s1(valid_s1),
      .agen_rd_s1(rd_s1),
      .agen_wr_s1(wr_s1),
      .agen_cw_s1(cw_s1),
      .agen_inv_s1(inv_s1),
      .agen_row_s1(row_s1),
      .agen_col_s1(col_s1),
      .agen_addr_s1(addr_s1),
      .agen_pair_s1(pair_s1),
      .agen_pform_s1(pform_s1),
      .agen_paddr_s1(paddr_s1),
      .agen_load_s0(load_s0),
      .agen_row_s0(row_s0),
      .agen_col_s0(col_s0),
      .agen_inv_s0(inv_s0),
      .agen_prow_s0(prow_s0),
      .agen_pcol_s0(pcol_s0),
      .agen_pinv_s0(pinv_s0),
      .agen_busy(busy),
      .agen_tag(agen_tag),
      .agen_hold(agen_hold),
      .agen_read_p(read_p)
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
      .TWO_PORT(TWO_PORT),
      .APERM(APERM),
      .AINV (AINV)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .tag(tag),
      .abort(abort),
      .act(act),
      .ops(ops),
      .nops(nops),
      .pair(pair),
      .dir(dir),
      .order(order),
      .amode(amode),
      .hammer(hammer),
      .iter(iter),
      .bound(bound),
      .hold_plan(hold_plan),
      .hold_start(hold_start),
      .log_live(log_live),
      .credit_free(credit_free),
      .hold(hold),
      .credit_ret(credit_ret),
      .credit_clean(credit_clean),
      .credit_drop(credit_drop),
      .valid_s1(valid_s1),
      .rd_s1(rd_s1),
      .wr_s1(wr_s1),
      .cw_s1(cw_s1),
      .inv_s1(inv_s1),
      .row_s1(16'(row_s1)),
      .col_s1(16'(col_s1)),
      .addr_s1(addr_s1),
      .pair_s1(pair_s1),
      .pform_s1(pform_s1),
      .paddr_s1(paddr_s1),
      .read_p(read_p),
      .busy(busy),
      .agen_tag(agen_tag),
      .agen_hold(agen_hold)
  );

  assign lane_done[lane] = (agen_tag == tag) && !busy && !start;

  // The issue-stage copy that the data generator registers belongs to the operation that
  // issues next, and every issued read or write has one. On a two-port memory the partner's
  // copy is row r + PROW at position (c + PCOL) mod CMUX with SPOL, wherever that row
  // exists, and a single-port memory drives none of the partner outputs.
  always @(posedge clk) begin
    if (rst_n) begin
      if (load_q) begin
        tb_agen_pkg::issue_copies++;
        if (!(valid_s1 && !cw_s1 && row_s1 == row_q && col_s1 == col_q && inv_s1 == inv_q))
          tb_agen_pkg::fail(
              $sformatf(
              "memory %0d: issue-stage copy differs from the issued operation", 100 * BUILD + lane
              ));
        if (TWO_PORT != 0 && int'(row_s1) + int'(pair[1:0]) < ROWS) begin
          tb_agen_pkg::partner_copies++;
          if (!(int'(prow_q) == int'(row_s1) + int'(pair[1:0]) &&
                int'(pcol_q) == (int'(col_s1) + int'(pair[2])) % CMUX && pinv_q == pair[4]))
            tb_agen_pkg::fail($sformatf("memory %0d: partner copy %0d,%0d differs", 100 * BUILD + lane,
                                        prow_q, pcol_q));
        end
      end else if (valid_s1 && !cw_s1) begin
        tb_agen_pkg::fail(
            $sformatf("memory %0d: operation issued without an issue-stage copy", 100 * BUILD + lane
            ));
      end
      if (TWO_PORT == 0 && {pair_s1, pform_s1, paddr_s1, prow_s0, pcol_s0, pinv_s0} != '0)
        tb_agen_pkg::fail($sformatf("memory %0d: partner outputs of a single-port memory",
                                    100 * BUILD + lane));
    end
    load_q <= load_s0;
    row_q  <= row_s0;
    col_q  <= col_s0;
    inv_q  <= inv_s0;
    prow_q <= prow_s0;
    pcol_q <= pcol_s0;
    pinv_q <= pinv_s0;
  end
end

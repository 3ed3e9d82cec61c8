// Memory side of one lane: the in-field unit's operations merged with the address
// generator's, the memory port, the lane comparator with the read tag, and the credits that
// clean or dropped reads give back. On a two-port register file we also compute the
// partner's word in a second data generator and steer the current and partner addresses and
// words to the read and write ports. Those selects come from registers and each data path
// passes one AND-OR level ahead of the port's stages.
module hb_lane_port (
    clk,
    rst_n,
    agen_load_s0,
    agen_prow_s0,
    agen_pcol_s0,
    agen_pinv_s0,
    lane_bc_bg_s0,
    lane_bc_iter_s0,
    lane_bc_ops_s0,
    lane_ctx_s1,
    agen_valid_s1,
    agen_rd_s1,
    agen_wr_s1,
    agen_cw_s1,
    agen_op_s1,
    agen_addr_s1,
    agen_pair_s1,
    agen_pform_s1,
    agen_paddr_s1,
    dgen_data_s1,
    safe_valid_s1,
    safe_rd_s1,
    safe_cw_s1,
    safe_addr_s1,
    sched_por_tm,
    own_req,
    own_gnt,
    fn_ce,
    fn_we,
    fn_addr,
    fn_waddr,
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
    mem_waddr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    lane_window,
    lane_port_err_p,
    port_ret_valid,
    port_ret_rdata,
    port_busy,
    sched_clr_p,
    cmp_quiet,
    cmp_transparent,
    safe_expect,
    cmp_busy,
    cmp_valid_s1,
    cmp_fail_s1,
    cmp_bits_s1,
    cmp_ctx_s1,
    cmp_op_s1,
    cmp_addr_s1,
    cmp_pair_read_s1,
    cmp_bira_addr_s1,
    bira_defer,
    cmp_defer_s1,
    bira_credit_clean,
    lane_fail,
    lane_fail_count,
    lane_credit_clean,
    lane_credit_drop
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  localparam integer AW = HB_MEM_AW[16*LANE+:16];
  localparam integer DW = HB_MEM_WIDTH[16*LANE+:16];
  localparam integer CMUX = HB_MEM_CMUX[16*LANE+:16];
  localparam integer RAW = HB_MEM_RAW[16*LANE+:16];
  localparam integer CAW = HB_MEM_CAW[16*LANE+:16];
  localparam integer RLAT = HB_MEM_RLAT[16*LANE+:16];
  localparam integer STAGES = HB_MEM_STAGES[16*LANE+:16];
  localparam integer CE_POL = HB_MEM_CE_POL[16*LANE+:16];
  localparam integer WE_POL = HB_MEM_WE_POL[16*LANE+:16];
  localparam integer MASK_POL = HB_MEM_MASK_POL[16*LANE+:16];
  localparam integer LAYOUT = HB_MEM_LAYOUT[16*LANE+:16];
  localparam integer TWIST = HB_MEM_TWIST[16*LANE+:16];
  localparam integer TWO_PORT = (HB_MEM_PORTS[16*LANE+:16] == 2) ? 1 : 0;
  localparam integer COL_W = (CAW > 0) ? CAW : 1;
  localparam integer COUNT_W = 16;
  // A two-port lane's reads also carry the pair-read flag and the analysis address
  localparam integer BASE_TAG_W = HB_CTX_W + HB_EL_NOPS_W + AW;
  localparam integer RTAG_W = BASE_TAG_W + TWO_PORT * (1 + AW);

  input wire clk;
  input wire rst_n;
  input wire agen_load_s0;
  input wire [RAW-1:0] agen_prow_s0;
  input wire [COL_W-1:0] agen_pcol_s0;
  input wire agen_pinv_s0;
  input wire [HB_EL_BG_W-1:0] lane_bc_bg_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  input wire [HB_EL_OPS_W-1:0] lane_bc_ops_s0;
  input wire [HB_CTX_W-1:0] lane_ctx_s1;
  input wire agen_valid_s1;
  input wire agen_rd_s1;
  input wire agen_wr_s1;
  input wire agen_cw_s1;
  input wire [HB_EL_NOPS_W-1:0] agen_op_s1;
  input wire [AW-1:0] agen_addr_s1;
  input wire agen_pair_s1;
  input wire agen_pform_s1;
  input wire [AW-1:0] agen_paddr_s1;
  input wire [DW-1:0] dgen_data_s1;
  input wire safe_valid_s1;
  input wire safe_rd_s1;
  input wire safe_cw_s1;
  input wire [AW-1:0] safe_addr_s1;
  input wire sched_por_tm;
  input wire own_req;
  input wire own_gnt;
  input wire fn_ce;
  input wire fn_we;
  input wire [AW-1:0] fn_addr;
  input wire [AW-1:0] fn_waddr;
  input wire [DW-1:0] fn_wdata;
  input wire [DW-1:0] fn_bmask;
  output wire [DW-1:0] fn_rdata;
  output wire mem_ce;
  output wire mem_we;
  output wire [AW-1:0] mem_addr;
  output wire [AW-1:0] mem_waddr;
  output wire [DW-1:0] mem_wdata;
  output wire [DW-1:0] mem_bmask;
  input wire [DW-1:0] mem_rdata;
  output wire lane_window;
  output wire lane_port_err_p;
  output wire port_ret_valid;
  output wire [DW-1:0] port_ret_rdata;
  output wire port_busy;
  input wire sched_clr_p;
  input wire cmp_quiet;
  input wire cmp_transparent;
  input wire [DW-1:0] safe_expect;
  output wire cmp_busy;
  output wire cmp_valid_s1;
  output wire cmp_fail_s1;
  output wire [DW-1:0] cmp_bits_s1;
  output wire [HB_CTX_W-1:0] cmp_ctx_s1;
  output wire [HB_EL_NOPS_W-1:0] cmp_op_s1;
  output wire [AW-1:0] cmp_addr_s1;
  output wire cmp_pair_read_s1;
  output wire [AW-1:0] cmp_bira_addr_s1;
  input wire bira_defer;
  output wire cmp_defer_s1;
  output wire bira_credit_clean;
  output wire lane_fail;
  output wire [HB_MS_COUNT_W-1:0] lane_fail_count;
  output wire lane_credit_clean;
  output wire lane_credit_drop;

  // Merge with the in-field unit, whose slots never meet the address generator's
  wire port_valid_s1 = agen_valid_s1 || safe_valid_s1;
  wire port_rd_s1 = agen_rd_s1 || safe_rd_s1;
  wire port_cw_s1 = agen_cw_s1 || safe_cw_s1;
  wire [HB_EL_NOPS_W-1:0] port_op_s1 = safe_valid_s1 ? {HB_EL_NOPS_W{1'b0}} : agen_op_s1;
  wire [AW-1:0] port_raddr_s1;
  wire [AW-1:0] port_waddr_s1;
  wire [RTAG_W-1:0] port_rtag_s1;
  wire [DW-1:0] port_expect_s1;
  wire [DW-1:0] port_wdata_s1;
  wire [DW-1:0] port_ret_expect;
  wire [RTAG_W-1:0] port_ret_rtag;
  wire [RTAG_W-1:0] cmp_rtag_s1;
  wire pair_credit;

  generate
    if (TWO_PORT != 0) begin : g_two
      // Partner word, without the neighborhood patterns that pairs never use
      wire [DW-1:0] pair_data_s1;

      hb_dgen #(
          .DW    (DW),
          .CMUX  (CMUX),
          .RAW   (RAW),
          .COL_W (COL_W),
          .LAYOUT(LAYOUT),
          .TWIST (TWIST),
          .NPSF  (0)
      ) u_pdgen (
          .clk(clk),
          .rst_n(rst_n),
          .agen_load_s0(agen_load_s0),
          .agen_row_s0(agen_prow_s0),
          .agen_col_s0(agen_pcol_s0),
          .agen_inv_s0(agen_pinv_s0),
          .lane_bc_bg_s0(lane_bc_bg_s0),
          .lane_bc_iter_s0(lane_bc_iter_s0),
          .dgen_data_s1(pair_data_s1)
      );

      // Port selects. Form 1 reads the partner and form 0 writes it, and the in-field unit
      // puts its one address on both ports.
      wire partner_read = agen_pair_s1 && agen_pform_s1;
      wire partner_write = agen_pair_s1 && !agen_pform_s1;
      wire current_read = !safe_valid_s1 && !partner_read;
      wire current_write = !safe_valid_s1 && !partner_write;

      assign port_raddr_s1 = ({AW{safe_valid_s1}} & safe_addr_s1) |
          ({AW{partner_read}} & agen_paddr_s1) | ({AW{current_read}} & agen_addr_s1);
      assign port_waddr_s1 = ({AW{safe_valid_s1}} & safe_addr_s1) |
          ({AW{partner_write}} & agen_paddr_s1) | ({AW{current_write}} & agen_addr_s1);
      assign port_expect_s1 = partner_read ? pair_data_s1 : dgen_data_s1;
      assign port_wdata_s1 = partner_write ? pair_data_s1 : dgen_data_s1;

      // The read of a pair, and the word that the write port takes in its cycle, where the
      // analysis places the pair's fails. For every other read the two addresses are equal.
      // The kind is looked up in the held element fields, which the next element replaces
      // only after this element's tag has come back, so never under an issued operation.
      wire [1:0] op_kind_s1 = lane_bc_ops_s0[HB_OP_W*agen_op_s1+1+:2];
      wire pair_read_s1 = agen_rd_s1 && (op_kind_s1 == HB_OPK_PAIR);

      assign port_rtag_s1 = {pair_read_s1, port_waddr_s1, lane_ctx_s1, port_op_s1, port_raddr_s1};
      assign cmp_pair_read_s1 = cmp_rtag_s1[BASE_TAG_W+AW];
      assign cmp_bira_addr_s1 = cmp_rtag_s1[BASE_TAG_W+:AW];

      // Deferred pair reads. Each gives its analysis credit back at the point where a clean
      // read does, so the two never meet in one cycle, and its fail stays out of the
      // analysis.
      wire ret_pair_read = port_ret_rtag[BASE_TAG_W+AW];
      assign cmp_defer_s1 = bira_defer && cmp_fail_s1 && cmp_pair_read_s1;
      assign pair_credit = bira_defer && ((STAGES > 0) ? (port_ret_valid && ret_pair_read) :
          (cmp_valid_s1 && cmp_pair_read_s1));
    end else begin : g_one
      wire pair_unused = ^{
        agen_load_s0,
        agen_prow_s0,
        agen_pcol_s0,
        agen_pinv_s0,
        lane_bc_bg_s0,
        lane_bc_iter_s0,
        lane_bc_ops_s0,
        agen_pair_s1,
        agen_pform_s1,
        agen_paddr_s1,
        bira_defer
      };

      assign port_raddr_s1 = safe_valid_s1 ? safe_addr_s1 : agen_addr_s1;
      assign port_waddr_s1 = port_raddr_s1;
      assign port_expect_s1 = dgen_data_s1;
      assign port_wdata_s1 = dgen_data_s1;
      assign port_rtag_s1 = {lane_ctx_s1, port_op_s1, port_raddr_s1};
      assign cmp_pair_read_s1 = 1'b0;
      assign cmp_bira_addr_s1 = cmp_addr_s1;
      assign cmp_defer_s1 = 1'b0;
      assign pair_credit = 1'b0;
    end
  endgenerate

  // Port
  hb_port #(
      .AW      (AW),
      .DW      (DW),
      .STAGES  (STAGES),
      .RLAT    (RLAT),
      .CE_POL  (CE_POL),
      .WE_POL  (WE_POL),
      .MASK_POL(MASK_POL),
      .RTAG_W  (RTAG_W),
      .TWO_PORT(TWO_PORT)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .agen_valid_s1(port_valid_s1),
      .agen_rd_s1(port_rd_s1),
      .agen_wr_s1(agen_wr_s1),
      .agen_cw_s1(port_cw_s1),
      .agen_addr_s1(port_raddr_s1),
      .agen_waddr_s1(port_waddr_s1),
      .agen_rtag_s1(port_rtag_s1),
      .dgen_data_s1(port_expect_s1),
      .dgen_wdata_s1(port_wdata_s1),
      .sched_por_tm(sched_por_tm),
      .own_req(own_req),
      .own_gnt(own_gnt),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr(fn_addr),
      .fn_waddr(fn_waddr),
      .fn_wdata(fn_wdata),
      .fn_bmask(fn_bmask),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_waddr(mem_waddr),
      .mem_wdata(mem_wdata),
      .mem_bmask(mem_bmask),
      .mem_rdata(mem_rdata),
      .lane_window(lane_window),
      .lane_port_err_p(lane_port_err_p),
      .port_ret_valid(port_ret_valid),
      .port_ret_rdata(port_ret_rdata),
      .port_ret_expect(port_ret_expect),
      .port_ret_rtag(port_ret_rtag),
      .port_busy(port_busy)
  );

  // Compare
  hb_cmp_lane #(
      .DW(DW),
      .RTAG_W(RTAG_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .cmp_quiet(cmp_quiet),
      .port_ret_valid(port_ret_valid),
      .port_ret_rdata(port_ret_rdata),
      .port_ret_expect(cmp_transparent ? safe_expect : port_ret_expect),
      .port_ret_rtag(port_ret_rtag),
      .cmp_busy(cmp_busy),
      .cmp_valid_s1(cmp_valid_s1),
      .cmp_fail_s1(cmp_fail_s1),
      .cmp_bits_s1(cmp_bits_s1),
      .cmp_rtag_s1(cmp_rtag_s1),
      .lane_fail(lane_fail),
      .lane_fail_count(lane_fail_count)
  );

  // Compare record
  assign cmp_ctx_s1  = cmp_rtag_s1[BASE_TAG_W-1-:HB_CTX_W];
  assign cmp_op_s1   = cmp_rtag_s1[AW+:HB_EL_NOPS_W];
  assign cmp_addr_s1 = cmp_rtag_s1[0+:AW];

  // Clean reads return their log and analysis credits
  // With return stages we take the compare one cycle early from the return registers,
  // because the small log's eight credits cover the longest read loop only that way.
  generate
    if (STAGES > 0) begin : g_credit_early
      wire credit_unused = ^{cmp_valid_s1, cmp_fail_s1};
      assign lane_credit_clean = port_ret_valid && (port_ret_rdata == port_ret_expect);
    end else begin : g_credit_cmp
      assign lane_credit_clean = cmp_valid_s1 && !cmp_fail_s1;
    end
  endgenerate

  // A read dropped at the port never compares, so its credit comes back at the drop. The
  // read flag is delayed to the pins beside the operation.
  wire lane_rd_at_pin;

  generate
    if (STAGES > 0) begin : g_rd_stages
      reg [STAGES-1:0] lane_rd_q;
      integer stage_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_rd_q <= {STAGES{1'b0}};
        end else begin
          lane_rd_q[0] <= agen_rd_s1;
          for (stage_index = 1; stage_index < STAGES; stage_index = stage_index + 1) begin
            lane_rd_q[stage_index] <= lane_rd_q[stage_index-1];
          end
        end
      end

      assign lane_rd_at_pin = lane_rd_q[STAGES-1];
    end else begin : g_rd_direct
      assign lane_rd_at_pin = agen_rd_s1;
    end
  endgenerate

  assign lane_credit_drop  = lane_port_err_p && lane_rd_at_pin;
  assign bira_credit_clean = lane_credit_clean || pair_credit;

endmodule

// Lane of one memory: the broadcast input register, the address and data generators, the
// memory port, the lane comparator and the lane part of the redundancy analysis. The element
// fields are taken with seq_bc_start and held while the element runs, so the first operation
// issues two cycles after the start reaches the lane.
module hb_lane (
    clk,
    rst_n,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_bc_abort,
    seq_bc_ops,
    seq_bc_pair,
    seq_bc_nops,
    seq_bc_dir,
    seq_bc_order,
    seq_bc_amode,
    seq_bc_bg,
    seq_bc_hammer,
    seq_bc_iter,
    seq_bc_skip,
    seq_bc_elem,
    seq_bc_transparent,
    seq_bc_log_en,
    seq_bc_bira_en,
    sched_lane_act,
    sched_bira_defer,
    sched_por_tm,
    own_req,
    own_gnt,
    sched_clr_p,
    sched_bira_clr_p,
    lane_tab_valid,
    lane_tab_target,
    log_credit_free,
    log_credit_ret_p,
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
    lane_tag,
    lane_idle,
    lane_window,
    lane_port_err_p,
    lane_fail,
    lane_fail_count,
    lane_cmp_valid_s1,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    lane_cmp_op_s1,
    lane_cmp_elem_s1,
    lane_cmp_iter_s1,
    lane_bira_busy,
    lane_bira_fail,
    lane_bira_defer,
    lane_bira_unrep,
    lane_bira_new_valid,
    lane_bira_new_target,
    lane_bira_store_valid,
    lane_bira_store_row,
    lane_bira_store_bit,
    lane_log_hold,
    safe_check_p,
    safe_restore_p,
    safe_check_mask,
    lane_sig_valid,
    lane_sig_data,
    lane_restore_done_p,
    sched_spare_pass,
    sched_spare_clr_p,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    lane_image1_valid,
    lane_image1_target,
    lane_image2_valid,
    lane_image2_target
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  localparam integer AW = HB_MEM_AW[16*LANE+:16];
  localparam integer DW = HB_MEM_WIDTH[16*LANE+:16];
  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  input wire clk;
  input wire rst_n;
  input wire seq_bc_start;
  input wire seq_bc_tag;
  input wire seq_bc_run;
  input wire seq_bc_abort;
  input wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  input wire [HB_PAIR_W-1:0] seq_bc_pair;
  input wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  input wire seq_bc_dir;
  input wire seq_bc_order;
  input wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  input wire [HB_EL_BG_W-1:0] seq_bc_bg;
  input wire [15:0] seq_bc_hammer;
  input wire [15:0] seq_bc_iter;
  input wire seq_bc_skip;
  input wire [HB_PROG_AW-1:0] seq_bc_elem;
  input wire seq_bc_transparent;
  input wire seq_bc_log_en;
  input wire seq_bc_bira_en;
  input wire sched_lane_act;
  input wire sched_bira_defer;
  input wire sched_por_tm;
  input wire own_req;
  input wire own_gnt;
  input wire sched_clr_p;
  input wire sched_bira_clr_p;
  input wire [SPARES-1:0] lane_tab_valid;
  input wire [SPARES*HB_TARGET_W-1:0] lane_tab_target;
  input wire [HB_LS_COUNT_W-1:0] log_credit_free;
  input wire log_credit_ret_p;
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
  output wire lane_tag;
  output wire lane_idle;
  output wire lane_window;
  output wire lane_port_err_p;
  output wire lane_fail;
  output wire [HB_MS_COUNT_W-1:0] lane_fail_count;
  output wire lane_cmp_valid_s1;
  output wire lane_cmp_fail_s1;
  output wire [DW-1:0] lane_cmp_bits_s1;
  output wire [AW-1:0] lane_cmp_addr_s1;
  output wire [HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  output wire [HB_PROG_AW-1:0] lane_cmp_elem_s1;
  output wire [15:0] lane_cmp_iter_s1;
  output wire lane_bira_busy;
  output wire lane_bira_fail;
  output wire lane_bira_defer;
  output wire lane_bira_unrep;
  output wire [SPARES-1:0] lane_bira_new_valid;
  output wire [SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  output wire [STORE_V-1:0] lane_bira_store_valid;
  output wire [STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  output wire [STORE_V*7-1:0] lane_bira_store_bit;
  output wire lane_log_hold;
  input wire safe_check_p;
  input wire safe_restore_p;
  input wire [DW-1:0] safe_check_mask;
  output wire lane_sig_valid;
  output wire [DW-1:0] lane_sig_data;
  output wire lane_restore_done_p;
  input wire [1:0] sched_spare_pass;
  input wire sched_spare_clr_p;
  output wire [SPARES-1:0] lane_spare_tested;
  output wire [2*SPARES-1:0] lane_spare_count;
  output wire [SPARES-1:0] lane_spare_more;
  output wire [2*SPARES*HB_TARGET_W-1:0] lane_spare_pos;
  output wire [SPARES-1:0] lane_image1_valid;
  output wire [SPARES*HB_TARGET_W-1:0] lane_image1_target;
  output wire [SPARES-1:0] lane_image2_valid;
  output wire [SPARES*HB_TARGET_W-1:0] lane_image2_target;

  // This memory's row of the tables
  localparam integer ROWS = HB_MEM_ROWS[16*LANE+:16];
  localparam integer CMUX = HB_MEM_CMUX[16*LANE+:16];
  localparam integer RAW = HB_MEM_RAW[16*LANE+:16];
  localparam integer CAW = HB_MEM_CAW[16*LANE+:16];
  localparam integer RLAT = HB_MEM_RLAT[16*LANE+:16];
  localparam integer LAYOUT = HB_MEM_LAYOUT[16*LANE+:16];
  localparam integer TWIST = HB_MEM_TWIST[16*LANE+:16];
  localparam [63:0] APERM = HB_MEM_APERM[64*LANE+:64];
  localparam [15:0] AINV = HB_MEM_AINV[16*LANE+:16];
  localparam integer TWO_PORT = (HB_MEM_PORTS[16*LANE+:16] == 2) ? 1 : 0;
  localparam integer COL_W = (CAW > 0) ? CAW : 1;
  localparam integer COUNT_W = 16;
  localparam [COUNT_W-1:0] ROWS_WIDE = ROWS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ROW_LAST_WIDE = ROWS_WIDE - 1'b1;

  // Element context ring. A read carries only the two-bit context of its element. The
  // barrier and broadcast keep element starts at least three cycles apart, so a context is
  // reused only after the longest issue-to-compare path of eight cycles.
  reg [HB_CTX_W-1:0] lane_ctx_s0;
  reg [HB_CTX_W-1:0] lane_ctx_s1;
  reg [HB_PROG_AW-1:0] lane_ctx_elem[0:HB_CTX_DEPTH-1];
  reg [COUNT_W-1:0] lane_ctx_iter[0:HB_CTX_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin : b_ctx_index
    integer ctx_index;
    if (!rst_n) begin
      lane_ctx_s0 <= {HB_CTX_W{1'b0}};
      lane_ctx_s1 <= {HB_CTX_W{1'b0}};
      for (ctx_index = 0; ctx_index < HB_CTX_DEPTH; ctx_index = ctx_index + 1) begin
        lane_ctx_elem[ctx_index] <= {HB_PROG_AW{1'b0}};
        lane_ctx_iter[ctx_index] <= {COUNT_W{1'b0}};
      end
    end else begin
      lane_ctx_s1 <= lane_ctx_s0;
      if (seq_bc_start) begin
        lane_ctx_s0 <= lane_ctx_s0 + 1'b1;
        lane_ctx_elem[lane_ctx_s0+1'b1] <= seq_bc_elem;
        lane_ctx_iter[lane_ctx_s0+1'b1] <= seq_bc_iter;
      end
    end
  end

  // Broadcast input register
  reg lane_bc_start_s0;
  reg lane_bc_abort_s0;
  reg lane_act_s0;
  reg lane_bira_en_s0;
  reg lane_bira_defer_s0;
  reg lane_bc_tag_s0;
  reg [HB_EL_OPS_W-1:0] lane_bc_ops_s0;
  reg [HB_PAIR_W-1:0] lane_bc_pair_s0;
  reg [HB_EL_NOPS_W-1:0] lane_bc_nops_s0;
  reg lane_bc_dir_s0;
  reg lane_bc_order_s0;
  reg [HB_EL_AMODE_W-1:0] lane_bc_amode_s0;
  reg [HB_EL_BG_W-1:0] lane_bc_bg_s0;
  reg [COUNT_W-1:0] lane_bc_hammer_s0;
  reg [COUNT_W-1:0] lane_bc_iter_s0;
  reg lane_bc_has_below_s0;
  reg lane_bc_has_above_s0;
  reg lane_bc_past_rows_s0;
  reg lane_bc_skip_s0;
  reg lane_log_live_s0;
  reg [HB_LS_COUNT_W-1:0] lane_credit_free_s0;
  reg lane_credit_ret_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_bc_start_s0 <= 1'b0;
      lane_bc_abort_s0 <= 1'b0;
      lane_act_s0 <= 1'b0;
      lane_bira_en_s0 <= 1'b0;
      lane_bira_defer_s0 <= 1'b0;
      lane_log_live_s0 <= 1'b0;
      lane_credit_free_s0 <= {HB_LS_COUNT_W{1'b0}};
      lane_credit_ret_s0 <= 1'b0;
    end else begin
      lane_bc_start_s0 <= seq_bc_start;
      lane_bc_abort_s0 <= seq_bc_abort;
      lane_act_s0 <= sched_lane_act;
      lane_bira_en_s0 <= seq_bc_bira_en;
      lane_bira_defer_s0 <= sched_bira_defer;
      lane_log_live_s0 <= seq_bc_run && seq_bc_log_en && sched_lane_act;
      lane_credit_free_s0 <= log_credit_free;
      lane_credit_ret_s0 <= log_credit_ret_p;
    end
  end

  // The element fields are valid only with seq_bc_start, so they load then and hold for
  // the whole element.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_bc_tag_s0 <= 1'b0;
      lane_bc_ops_s0 <= {HB_EL_OPS_W{1'b0}};
      lane_bc_pair_s0 <= {HB_PAIR_W{1'b0}};
      lane_bc_nops_s0 <= {HB_EL_NOPS_W{1'b0}};
      lane_bc_dir_s0 <= 1'b0;
      lane_bc_order_s0 <= 1'b0;
      lane_bc_amode_s0 <= HB_AMODE_ALL;
      lane_bc_bg_s0 <= HB_BG_SOLID;
      lane_bc_hammer_s0 <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      lane_bc_iter_s0 <= {COUNT_W{1'b0}};
      lane_bc_has_below_s0 <= 1'b0;
      lane_bc_has_above_s0 <= 1'b1;
      lane_bc_past_rows_s0 <= 1'b0;
      lane_bc_skip_s0 <= 1'b0;
    end else if (seq_bc_start) begin
      lane_bc_tag_s0 <= seq_bc_tag;
      lane_bc_ops_s0 <= seq_bc_ops;
      lane_bc_pair_s0 <= seq_bc_pair;
      lane_bc_nops_s0 <= seq_bc_nops;
      lane_bc_dir_s0 <= seq_bc_dir;
      lane_bc_order_s0 <= seq_bc_order;
      lane_bc_amode_s0 <= seq_bc_amode;
      lane_bc_bg_s0 <= seq_bc_bg;
      lane_bc_hammer_s0 <= seq_bc_hammer;
      lane_bc_iter_s0 <= seq_bc_iter;
      lane_bc_has_below_s0 <= (seq_bc_iter != {COUNT_W{1'b0}});
      lane_bc_has_above_s0 <= (seq_bc_iter < ROW_LAST_WIDE);
      lane_bc_past_rows_s0 <= (seq_bc_iter >= ROWS_WIDE);
      lane_bc_skip_s0 <= seq_bc_skip;
    end
  end

  // In-field controls. The transparent flag and the in-field commands change only while the
  // lane is idle.
  reg lane_transparent_s0;
  reg lane_safe_check_s0;
  reg lane_safe_restore_s0;
  reg [2:0] lane_bc_elem_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_transparent_s0 <= 1'b0;
      lane_safe_check_s0 <= 1'b0;
      lane_safe_restore_s0 <= 1'b0;
      lane_bc_elem_s0 <= 3'd0;
    end else begin
      lane_transparent_s0  <= seq_bc_transparent;
      lane_safe_check_s0   <= safe_check_p;
      lane_safe_restore_s0 <= safe_restore_p;
      if (seq_bc_start) lane_bc_elem_s0 <= seq_bc_elem[2:0];
    end
  end

  // Issue
  wire agen_valid_s1;
  wire agen_rd_s1;
  wire agen_wr_s1;
  wire agen_cw_s1;
  wire agen_inv_s1;
  wire [HB_EL_NOPS_W-1:0] agen_op_s1;
  wire [RAW-1:0] agen_row_s1;
  wire [COL_W-1:0] agen_col_s1;
  wire [AW-1:0] agen_addr_s1;
  wire agen_load_s0;
  wire [RAW-1:0] agen_row_s0;
  wire [COL_W-1:0] agen_col_s0;
  wire agen_inv_s0;
  wire agen_pair_s1;
  wire agen_pform_s1;
  wire [AW-1:0] agen_paddr_s1;
  wire [RAW-1:0] agen_prow_s0;
  wire [COL_W-1:0] agen_pcol_s0;
  wire agen_pinv_s0;
  wire agen_busy;
  wire agen_tag;
  wire agen_hold;
  wire agen_read_p;
  wire lane_bira_hold;
  wire lane_credit_clean;
  wire lane_credit_drop;
  wire agen_begin_p;
  wire agen_end_p;
  wire agen_stop_p;
  wire [RAW-1:0] agen_row_pos;
  wire [COL_W-1:0] agen_col_pos;

  hb_agen #(
      .ROWS (ROWS),
      .CMUX (CMUX),
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .RLAT (RLAT),
      .APERM(APERM),
      .AINV (AINV),
      .TWO_PORT(TWO_PORT)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .lane_bc_start_s0(lane_bc_start_s0),
      .lane_bc_tag_s0(lane_bc_tag_s0),
      .lane_bc_abort_s0(lane_bc_abort_s0),
      .lane_act_s0(lane_act_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_bc_pair_s0(lane_bc_pair_s0),
      .lane_bc_nops_s0(lane_bc_nops_s0),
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
      .agen_valid_s1(agen_valid_s1),
      .agen_rd_s1(agen_rd_s1),
      .agen_wr_s1(agen_wr_s1),
      .agen_cw_s1(agen_cw_s1),
      .agen_inv_s1(agen_inv_s1),
      .agen_op_s1(agen_op_s1),
      .agen_row_s1(agen_row_s1),
      .agen_col_s1(agen_col_s1),
      .agen_addr_s1(agen_addr_s1),
      .agen_load_s0(agen_load_s0),
      .agen_row_s0(agen_row_s0),
      .agen_col_s0(agen_col_s0),
      .agen_inv_s0(agen_inv_s0),
      .agen_pair_s1(agen_pair_s1),
      .agen_pform_s1(agen_pform_s1),
      .agen_paddr_s1(agen_paddr_s1),
      .agen_prow_s0(agen_prow_s0),
      .agen_pcol_s0(agen_pcol_s0),
      .agen_pinv_s0(agen_pinv_s0),
      .agen_busy(agen_busy),
      .agen_tag(agen_tag),
      .agen_hold(agen_hold),
      .agen_read_p(agen_read_p),
      .agen_begin_p(agen_begin_p),
      .agen_end_p(agen_end_p),
      .agen_stop_p(agen_stop_p),
      .agen_row_pos(agen_row_pos),
      .agen_col_pos(agen_col_pos)
  );

  // Data
  // The data generator works from the issue stage, so the registered copies of the
  // operation are for the address and the checkers only.
  wire lane_issue_unused = ^{agen_inv_s1, agen_row_s1, agen_col_s1};
  wire [DW-1:0] dgen_data_s1;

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
      .agen_load_s0(agen_load_s0),
      .agen_row_s0(agen_row_s0),
      .agen_col_s0(agen_col_s0),
      .agen_inv_s0(agen_inv_s0),
      .lane_bc_bg_s0(lane_bc_bg_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .dgen_data_s1(dgen_data_s1)
  );

  // In-field issue, merged with the address generator's, which is idle whenever it runs
  wire port_ret_valid;
  wire [DW-1:0] port_ret_rdata;
  wire port_busy;
  wire cmp_valid_s1;
  wire [DW-1:0] cmp_bits_s1;
  wire safe_valid_s1;
  wire safe_rd_s1;
  wire safe_cw_s1;
  wire [AW-1:0] safe_addr_s1;
  wire [DW-1:0] safe_expect;
  wire safe_busy;

  hb_safe_lane #(
      .ROWS (ROWS),
      .CMUX (CMUX),
      .RAW  (RAW),
      .CAW  (CAW),
      .AW   (AW),
      .DW   (DW),
      .RLAT (RLAT),
      .APERM(APERM),
      .AINV (AINV)
  ) u_safe (
      .clk(clk),
      .rst_n(rst_n),
      .lane_act_s0(lane_act_s0),
      .lane_transparent_s0(lane_transparent_s0),
      .lane_bc_dir_s0(lane_bc_dir_s0),
      .lane_bc_order_s0(lane_bc_order_s0),
      .lane_bc_elem_s0(lane_bc_elem_s0),
      .safe_check_s0(lane_safe_check_s0),
      .safe_restore_s0(lane_safe_restore_s0),
      .safe_check_mask(safe_check_mask),
      .agen_begin_p(agen_begin_p),
      .agen_end_p(agen_end_p),
      .agen_stop_p(agen_stop_p),
      .agen_row_pos(agen_row_pos),
      .agen_col_pos(agen_col_pos),
      .port_busy(port_busy),
      .port_ret_valid(port_ret_valid),
      .port_ret_rdata(port_ret_rdata),
      .cmp_valid_s1(cmp_valid_s1),
      .cmp_bits_s1(cmp_bits_s1),
      .safe_valid_s1(safe_valid_s1),
      .safe_rd_s1(safe_rd_s1),
      .safe_cw_s1(safe_cw_s1),
      .safe_addr_s1(safe_addr_s1),
      .safe_expect(safe_expect),
      .safe_busy(safe_busy),
      .safe_restore_done_p(lane_restore_done_p),
      .safe_sig_valid(lane_sig_valid),
      .safe_sig_data(lane_sig_data)
  );

  // Port and compare, with the partner's word and the pair steering of a two-port memory.
  // In transparent mode the expected word comes from the in-field part.
  wire cmp_busy;
  wire lane_spare_quiet;
  wire [SPARES-1:0] lane_spare_flag;
  wire [HB_CTX_W-1:0] cmp_ctx_s1;
  wire cmp_pair_read_s1;
  wire [AW-1:0] cmp_bira_addr_s1;
  wire cmp_defer_s1;
  wire bira_credit_clean;

  hb_lane_port #(
      .LANE(LANE)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .agen_load_s0(agen_load_s0),
      .agen_prow_s0(agen_prow_s0),
      .agen_pcol_s0(agen_pcol_s0),
      .agen_pinv_s0(agen_pinv_s0),
      .lane_bc_bg_s0(lane_bc_bg_s0),
      .lane_bc_iter_s0(lane_bc_iter_s0),
      .lane_bc_ops_s0(lane_bc_ops_s0),
      .lane_ctx_s1(lane_ctx_s1),
      .agen_valid_s1(agen_valid_s1),
      .agen_rd_s1(agen_rd_s1),
      .agen_wr_s1(agen_wr_s1),
      .agen_cw_s1(agen_cw_s1),
      .agen_op_s1(agen_op_s1),
      .agen_addr_s1(agen_addr_s1),
      .agen_pair_s1(agen_pair_s1),
      .agen_pform_s1(agen_pform_s1),
      .agen_paddr_s1(agen_paddr_s1),
      .dgen_data_s1(dgen_data_s1),
      .safe_valid_s1(safe_valid_s1),
      .safe_rd_s1(safe_rd_s1),
      .safe_cw_s1(safe_cw_s1),
      .safe_addr_s1(safe_addr_s1),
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
      .port_busy(port_busy),
      .sched_clr_p(sched_clr_p),
      .cmp_quiet(lane_transparent_s0 | lane_spare_quiet),
      .cmp_transparent(lane_transparent_s0),
      .safe_expect(safe_expect),
      .cmp_busy(cmp_busy),
      .cmp_valid_s1(cmp_valid_s1),
      .cmp_fail_s1(lane_cmp_fail_s1),
      .cmp_bits_s1(cmp_bits_s1),
      .cmp_ctx_s1(cmp_ctx_s1),
      .cmp_op_s1(lane_cmp_op_s1),
      .cmp_addr_s1(lane_cmp_addr_s1),
      .cmp_pair_read_s1(cmp_pair_read_s1),
      .cmp_bira_addr_s1(cmp_bira_addr_s1),
      .bira_defer(lane_bira_defer_s0),
      .cmp_defer_s1(cmp_defer_s1),
      .bira_credit_clean(bira_credit_clean),
      .lane_fail(lane_fail),
      .lane_fail_count(lane_fail_count),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(lane_credit_drop)
  );

  // Compare record
  assign lane_cmp_valid_s1 = cmp_valid_s1;
  assign lane_cmp_bits_s1  = cmp_bits_s1;
  assign lane_cmp_elem_s1  = lane_ctx_elem[cmp_ctx_s1];
  assign lane_cmp_iter_s1  = lane_ctx_iter[cmp_ctx_s1];

  // Redundancy analysis. A deferred pair-read fail stays out of it and has already given its
  // credit back with the clean reads.
  wire bira_cmp_fail_s1 = lane_cmp_fail_s1 && !cmp_defer_s1;

  hb_bira_lane #(
      .LANE(LANE)
  ) u_bira (
      .clk(clk),
      .rst_n(rst_n),
      .sched_bira_clr_p(sched_bira_clr_p),
      .bira_en(lane_bira_en_s0),
      .tab_valid(lane_tab_valid),
      .tab_target(lane_tab_target),
      .spare_flag(lane_spare_flag),
      .spare_more(lane_spare_more),
      .lane_read_p(agen_read_p),
      .lane_credit_clean(bira_credit_clean),
      .lane_credit_drop(lane_credit_drop),
      .lane_cmp_fail_s1(bira_cmp_fail_s1),
      .lane_cmp_defer_s1(cmp_defer_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(cmp_bira_addr_s1),
      .bira_hold(lane_bira_hold),
      .bira_busy(lane_bira_busy),
      .bira_fail(lane_bira_fail),
      .bira_defer(lane_bira_defer),
      .bira_unrep(lane_bira_unrep),
      .bira_new_valid(lane_bira_new_valid),
      .bira_new_target(lane_bira_new_target),
      .bira_store_valid(lane_bira_store_valid),
      .bira_store_row(lane_bira_store_row),
      .bira_store_bit(lane_bira_store_bit)
  );

  // Spare test. Its reads are quiet at the compare, so they never count, log or reach the
  // analysis, and only the recorder sees their failing bits. It never sees a pair's read,
  // which can fail on the partner's lines rather than on the spare.
  hb_bira_spare #(
      .LANE(LANE)
  ) u_spare (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .spare_clr_p(sched_spare_clr_p),
      .spare_pass(sched_spare_pass),
      .lane_act(sched_lane_act),
      .tab_valid(lane_tab_valid),
      .tab_target(lane_tab_target),
      .lane_cmp_valid_s1(lane_cmp_valid_s1 && !cmp_pair_read_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .spare_quiet(lane_spare_quiet),
      .spare_tested(lane_spare_tested),
      .spare_count(lane_spare_count),
      .spare_more(lane_spare_more),
      .spare_pos(lane_spare_pos),
      .spare_flag(lane_spare_flag),
      .image1_valid(lane_image1_valid),
      .image1_target(lane_image1_target),
      .image2_valid(lane_image2_valid),
      .image2_target(lane_image2_target)
  );

  assign lane_log_hold = agen_hold;

  // Barrier answers, both taken from the registers of one edge
  assign lane_tag = agen_tag;
  assign lane_idle = !(agen_busy || agen_valid_s1 || port_busy || cmp_busy || safe_busy ||
      safe_valid_s1);

endmodule

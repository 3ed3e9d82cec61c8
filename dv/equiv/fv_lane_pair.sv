// Address and data registers of one lane, clean and faulty, from reset on
module fv_lane_pair (
    clk,
    rst_n
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  localparam integer AW = HB_MEM_AW[16*LANE+:16];
  localparam integer DW = HB_MEM_WIDTH[16*LANE+:16];
  localparam integer RAW = HB_MEM_RAW[16*LANE+:16];
  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer TWO_PORT = (HB_MEM_PORTS[16*LANE+:16] == 2) ? 1 : 0;

  input wire clk;
  input wire rst_n;

  // Free inputs, shared by both lanes
  (* anyseq *) wire seq_bc_start;
  (* anyseq *) wire seq_bc_tag;
  (* anyseq *) wire seq_bc_run;
  (* anyseq *) wire seq_bc_abort;
  (* anyseq *) wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  (* anyseq *) wire [HB_PAIR_W-1:0] seq_bc_pair;
  (* anyseq *) wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  (* anyseq *) wire seq_bc_dir;
  (* anyseq *) wire seq_bc_order;
  (* anyseq *) wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  (* anyseq *) wire [HB_EL_BG_W-1:0] seq_bc_bg;
  (* anyseq *) wire [15:0] seq_bc_hammer;
  (* anyseq *) wire [15:0] seq_bc_iter;
  (* anyseq *) wire seq_bc_skip;
  (* anyseq *) wire [HB_PROG_AW-1:0] seq_bc_elem;
  (* anyseq *) wire seq_bc_transparent;
  (* anyseq *) wire seq_bc_log_en;
  (* anyseq *) wire seq_bc_bira_en;
  (* anyseq *) wire sched_lane_act;
  (* anyseq *) wire sched_por_tm;
  (* anyseq *) wire own_req;
  (* anyseq *) wire own_gnt;
  (* anyseq *) wire sched_clr_p;
  (* anyseq *) wire sched_bira_clr_p;
  (* anyseq *) wire [SPARES-1:0] lane_tab_valid;
  (* anyseq *) wire [SPARES*HB_TARGET_W-1:0] lane_tab_target;
  (* anyseq *) wire [HB_LS_COUNT_W-1:0] log_credit_free;
  (* anyseq *) wire log_credit_ret_p;
  (* anyseq *) wire fn_ce;
  (* anyseq *) wire fn_we;
  (* anyseq *) wire [AW-1:0] fn_addr;
  (* anyseq *) wire [AW-1:0] fn_waddr;
  (* anyseq *) wire [DW-1:0] fn_wdata;
  (* anyseq *) wire [DW-1:0] fn_bmask;
  (* anyseq *) wire [DW-1:0] mem_rdata;
  (* anyseq *) wire safe_check_p;
  (* anyseq *) wire safe_restore_p;
  (* anyseq *) wire [DW-1:0] safe_check_mask;

  // Driven by the proof script from the two copies
  wire [RAW-1:0] gold_row_s1;
  wire [RAW-1:0] gate_row_s1;
  wire [DW-1:0] gold_data_s1;
  wire [DW-1:0] gate_data_s1;

  // Partner row and word and the secondary-access decision of a two-port lane
  wire [RAW-1:0] gold_prow_s1;
  wire [RAW-1:0] gate_prow_s1;
  wire [DW-1:0] gold_pdata_s1;
  wire [DW-1:0] gate_pdata_s1;
  wire gold_second;
  wire gate_second;

  hb_lane_gold #(
      .LANE(LANE)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .seq_bc_start(seq_bc_start),
      .seq_bc_tag(seq_bc_tag),
      .seq_bc_run(seq_bc_run),
      .seq_bc_abort(seq_bc_abort),
      .seq_bc_ops(seq_bc_ops),
      .seq_bc_pair(seq_bc_pair),
      .seq_bc_nops(seq_bc_nops),
      .seq_bc_dir(seq_bc_dir),
      .seq_bc_order(seq_bc_order),
      .seq_bc_amode(seq_bc_amode),
      .seq_bc_bg(seq_bc_bg),
      .seq_bc_hammer(seq_bc_hammer),
      .seq_bc_iter(seq_bc_iter),
      .seq_bc_skip(seq_bc_skip),
      .seq_bc_elem(seq_bc_elem),
      .seq_bc_transparent(seq_bc_transparent),
      .seq_bc_log_en(seq_bc_log_en),
      .seq_bc_bira_en(seq_bc_bira_en),
      .sched_lane_act(sched_lane_act),
      .sched_bira_defer(1'b0),
      .sched_por_tm(sched_por_tm),
      .own_req(own_req),
      .own_gnt(own_gnt),
      .sched_clr_p(sched_clr_p),
      .sched_bira_clr_p(sched_bira_clr_p),
      .lane_tab_valid(lane_tab_valid),
      .lane_tab_target(lane_tab_target),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr(fn_addr),
      .fn_waddr(fn_waddr),
      .fn_wdata(fn_wdata),
      .fn_bmask(fn_bmask),
      .mem_rdata(mem_rdata),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask)
  );

  hb_lane_gate #(
      .LANE(LANE)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .seq_bc_start(seq_bc_start),
      .seq_bc_tag(seq_bc_tag),
      .seq_bc_run(seq_bc_run),
      .seq_bc_abort(seq_bc_abort),
      .seq_bc_ops(seq_bc_ops),
      .seq_bc_pair(seq_bc_pair),
      .seq_bc_nops(seq_bc_nops),
      .seq_bc_dir(seq_bc_dir),
      .seq_bc_order(seq_bc_order),
      .seq_bc_amode(seq_bc_amode),
      .seq_bc_bg(seq_bc_bg),
      .seq_bc_hammer(seq_bc_hammer),
      .seq_bc_iter(seq_bc_iter),
      .seq_bc_skip(seq_bc_skip),
      .seq_bc_elem(seq_bc_elem),
      .seq_bc_transparent(seq_bc_transparent),
      .seq_bc_log_en(seq_bc_log_en),
      .seq_bc_bira_en(seq_bc_bira_en),
      .sched_lane_act(sched_lane_act),
      .sched_bira_defer(1'b0),
      .sched_por_tm(sched_por_tm),
      .own_req(own_req),
      .own_gnt(own_gnt),
      .sched_clr_p(sched_clr_p),
      .sched_bira_clr_p(sched_bira_clr_p),
      .lane_tab_valid(lane_tab_valid),
      .lane_tab_target(lane_tab_target),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr(fn_addr),
      .fn_waddr(fn_waddr),
      .fn_wdata(fn_wdata),
      .fn_bmask(fn_bmask),
      .mem_rdata(mem_rdata),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  always @(*) begin
    if (!fv_first) begin
      assert (gold_row_s1 == gate_row_s1);
      assert (gold_data_s1 == gate_data_s1);
      if (TWO_PORT != 0) begin
        assert (gold_prow_s1 == gate_prow_s1);
        assert (gold_pdata_s1 == gate_pdata_s1);
        assert (gold_second == gate_second);
      end
    end
  end

endmodule

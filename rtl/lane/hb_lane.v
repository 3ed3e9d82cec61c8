module hb_lane (
    clk,
    rst_n,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_bc_abort,
    seq_bc_ops,
    seq_bc_nops,
    seq_bc_dir,
    seq_bc_order,
    seq_bc_amode,
    seq_bc_bg,
    seq_bc_hammer,
    seq_bc_iter,
    seq_bc_bound,
    seq_bc_elem,
    seq_bc_transparent,
    seq_bc_log_en,
    seq_bc_bira_en,
    sched_lane_act,
    sched_por_tm,
    own_req,
    own_gnt,
    sched_clr_p,
    fn_ce,
    fn_we,
    fn_addr,
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    lane_tag,
    lane_idle,
    lane_window,
    lane_port_err_p,
    lane_fail,
    lane_fail_count
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  localparam integer AW = HB_MEM_AW[16*LANE+:16];
  localparam integer DW = HB_MEM_WIDTH[16*LANE+:16];

  input wire clk;
  input wire rst_n;
  input wire seq_bc_start;
  input wire seq_bc_tag;
  input wire seq_bc_run;
  input wire seq_bc_abort;
  input wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  input wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  input wire seq_bc_dir;
  input wire seq_bc_order;
  input wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  input wire [HB_EL_BG_W-1:0] seq_bc_bg;
  input wire [15:0] seq_bc_hammer;
  input wire [15:0] seq_bc_iter;
  input wire [1:0] seq_bc_bound;
  input wire [HB_PROG_AW-1:0] seq_bc_elem;
  input wire seq_bc_transparent;
  input wire seq_bc_log_en;
  input wire seq_bc_bira_en;
  input wire sched_lane_act;
  input wire sched_por_tm;
  input wire own_req;
  input wire own_gnt;
  input wire sched_clr_p;
  input wire fn_ce;
  input wire fn_we;
  input wire [AW-1:0] fn_addr;
  input wire [DW-1:0] fn_wdata;
  input wire [DW-1:0] fn_bmask;
  output wire [DW-1:0] fn_rdata;
  output wire mem_ce;
  output wire mem_we;
  output wire [AW-1:0] mem_addr;
  output wire [DW-1:0] mem_wdata;
  output wire [DW-1:0] mem_bmask;
  input wire [DW-1:0] mem_rdata;
  output wire lane_tag;
  output wire lane_idle;
  output wire lane_window;
  output wire lane_port_err_p;
  output wire lane_fail;
  output wire [HB_MS_COUNT_W-1:0] lane_fail_count;

  // Port list only: the body lands with the lane units
endmodule

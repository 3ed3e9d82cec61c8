module hb_seq (
    clk,
    rst_n,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    seq_win_rdata,
    lane_tag,
    lane_idle,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_progress,
    seq_cur_elem,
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
    seq_bc_bira_en
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_seq_start_p;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_abort;
  input wire sched_seq_transparent;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  output wire [31:0] seq_win_rdata;
  input wire [HB_NMEM-1:0] lane_tag;
  input wire [HB_NMEM-1:0] lane_idle;
  output wire seq_busy;
  output wire seq_done_p;
  output wire seq_aborted;
  output wire seq_err_prog_p;
  output wire seq_progress;
  output wire [HB_PROG_AW-1:0] seq_cur_elem;
  output wire seq_bc_start;
  output wire seq_bc_tag;
  output wire seq_bc_run;
  output wire seq_bc_abort;
  output wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  output wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  output wire seq_bc_dir;
  output wire seq_bc_order;
  output wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  output wire [HB_EL_BG_W-1:0] seq_bc_bg;
  output wire [15:0] seq_bc_hammer;
  output wire [15:0] seq_bc_iter;
  output wire [1:0] seq_bc_bound;
  output wire [HB_PROG_AW-1:0] seq_bc_elem;
  output wire seq_bc_transparent;
  output wire seq_bc_log_en;
  output wire seq_bc_bira_en;

  // Port list only: the body lands with the sequencer
endmodule

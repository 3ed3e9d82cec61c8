module hb_sched (
    clk,
    rst_n,
    por_en,
    por_repair_en,
    acc_cmd_start_p,
    acc_cmd_abort_p,
    acc_run_alg,
    acc_run_ustart,
    acc_run_log_en,
    acc_run_bira_en,
    acc_group_en,
    acc_mem_en,
    acc_budget,
    acc_wdog,
    safe_claim,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_progress,
    lane_window,
    lane_fail,
    own_gnt,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    sched_por_tm,
    sched_req,
    sched_clr_p,
    sched_busy,
    sched_done,
    sched_pass,
    sched_aborted,
    sched_owner,
    sched_group,
    sched_ready,
    sched_ready_pass,
    sched_por_ran,
    sched_mem_done,
    sched_mem_skip,
    sched_err_set
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire por_en;
  input wire por_repair_en;
  input wire acc_cmd_start_p;
  input wire acc_cmd_abort_p;
  input wire [HB_RUN_ALG_W-1:0] acc_run_alg;
  input wire [HB_RUN_USTART_W-1:0] acc_run_ustart;
  input wire acc_run_log_en;
  input wire acc_run_bira_en;
  input wire [HB_NGRP-1:0] acc_group_en;
  input wire [HB_NMEM-1:0] acc_mem_en;
  input wire [15:0] acc_budget;
  input wire [31:0] acc_wdog;
  input wire safe_claim;
  input wire seq_busy;
  input wire seq_done_p;
  input wire seq_aborted;
  input wire seq_err_prog_p;
  input wire seq_progress;
  input wire [HB_NMEM-1:0] lane_window;
  input wire [HB_NMEM-1:0] lane_fail;
  input wire [HB_NMEM-1:0] own_gnt;
  output wire sched_seq_start_p;
  output wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  output wire [HB_PROG_AW-1:0] sched_seq_ustart;
  output wire sched_seq_abort;
  output wire sched_seq_transparent;
  output wire sched_log_en;
  output wire sched_bira_en;
  output wire [HB_NMEM-1:0] sched_lane_act;
  output wire sched_por_tm;
  output wire [HB_NMEM-1:0] sched_req;
  output wire sched_clr_p;
  output wire sched_busy;
  output wire sched_done;
  output wire sched_pass;
  output wire sched_aborted;
  output wire [1:0] sched_owner;
  output wire [1:0] sched_group;
  output wire sched_ready;
  output wire sched_ready_pass;
  output wire sched_por_ran;
  output wire [HB_NMEM-1:0] sched_mem_done;
  output wire [HB_NMEM-1:0] sched_mem_skip;
  output wire [HB_ERR_W-1:0] sched_err_set;

  // Port list only: the body lands with the scheduler
endmodule

module hb_acc (
    clk,
    rst_n,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    pclk,
    presetn,
    psel,
    penable,
    pwrite,
    paddr,
    pprot,
    pstrb,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    acc_cmd_start_p,
    acc_cmd_abort_p,
    acc_cmd_fuse_append_p,
    acc_cmd_repair_apply_p,
    acc_run_alg,
    acc_run_ustart,
    acc_run_log_en,
    acc_run_bira_en,
    acc_run_repair_en,
    acc_group_en,
    acc_mem_en,
    acc_budget,
    acc_wdog,
    acc_safe_en,
    acc_safe_ctrl,
    acc_safe_period,
    acc_safe_mask,
    acc_safe_gnt_to,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    seq_win_rdata,
    log_win_rdata,
    fuse_win_rdata,
    sched_busy,
    sched_done,
    sched_pass,
    sched_aborted,
    sched_owner,
    sched_group,
    sched_ready,
    sched_ready_pass,
    sched_por_ran,
    seq_cur_elem,
    err_set,
    err_info,
    mem_done,
    mem_fail,
    mem_skip,
    mem_unrep,
    mem_repaired,
    mem_fail_count,
    log_status,
    fuse_status,
    safe_status,
    safe_failed,
    safe_skipped
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;
  input wire pclk;
  input wire presetn;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [HB_REG_AW-1:0] paddr;
  input wire [2:0] pprot;
  input wire [3:0] pstrb;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire acc_cmd_start_p;
  output wire acc_cmd_abort_p;
  output wire acc_cmd_fuse_append_p;
  output wire acc_cmd_repair_apply_p;
  output wire [HB_RUN_ALG_W-1:0] acc_run_alg;
  output wire [HB_RUN_USTART_W-1:0] acc_run_ustart;
  output wire acc_run_log_en;
  output wire acc_run_bira_en;
  output wire acc_run_repair_en;
  output wire [HB_NGRP-1:0] acc_group_en;
  output wire [HB_NMEM-1:0] acc_mem_en;
  output wire [15:0] acc_budget;
  output wire [31:0] acc_wdog;
  output wire acc_safe_en;
  output wire [31:0] acc_safe_ctrl;
  output wire [31:0] acc_safe_period;
  output wire [HB_NMEM-1:0] acc_safe_mask;
  output wire [15:0] acc_safe_gnt_to;
  output wire acc_win_rd;
  output wire acc_win_wr;
  output wire [HB_REG_AW-1:0] acc_win_addr;
  output wire [31:0] acc_win_wdata;
  output wire [3:0] acc_win_strb;
  input wire [31:0] seq_win_rdata;
  input wire [31:0] log_win_rdata;
  input wire [31:0] fuse_win_rdata;
  input wire sched_busy;
  input wire sched_done;
  input wire sched_pass;
  input wire sched_aborted;
  input wire [1:0] sched_owner;
  input wire [1:0] sched_group;
  input wire sched_ready;
  input wire sched_ready_pass;
  input wire sched_por_ran;
  input wire [HB_PROG_AW-1:0] seq_cur_elem;
  input wire [HB_ERR_W-1:0] err_set;
  input wire [31:0] err_info;
  input wire [HB_NMEM-1:0] mem_done;
  input wire [HB_NMEM-1:0] mem_fail;
  input wire [HB_NMEM-1:0] mem_skip;
  input wire [HB_NMEM-1:0] mem_unrep;
  input wire [HB_NMEM-1:0] mem_repaired;
  input wire [HB_NMEM*HB_MS_COUNT_W-1:0] mem_fail_count;
  input wire [31:0] log_status;
  input wire [31:0] fuse_status;
  input wire [31:0] safe_status;
  input wire [HB_NMEM-1:0] safe_failed;
  input wire [HB_NMEM-1:0] safe_skipped;

  // Port list only: the body lands with the access unit
endmodule

// Hillsboro-MBIST top level. The access unit carries the TAP and APB into the BIST clock
// domain, where the scheduler drives the test engine (sequencer, lanes and log) and the
// repair side (table, fuse controller, allocator and chain), and the in-field manager borrows
// the engine between runs. The build is chosen by the hb_cfg.vh that the file list puts
// first on the include path.
module hb_top (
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
    por_en,
    por_repair_en,
    ready,
    ready_pass,
    irq,
    alarm,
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
    own_req,
    own_gnt,
    own_intact,
    rep_shift,
    rep_update,
    rep_capture,
    rep_sdi,
    rep_sdo,
    fuse_addr,
    fuse_rd,
    fuse_rdata,
    fuse_pgm,
    fuse_pgm_bit,
    fuse_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  // BIST clock domain
  input wire clk;
  input wire rst_n;

  // IEEE 1149.1 TAP
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;

  // APB4 slave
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

  // Straps and system status
  input wire por_en;
  input wire por_repair_en;
  output wire ready;
  output wire ready_pass;
  output wire irq;
  output wire alarm;

  // Functional masters
  input wire [HB_NMEM-1:0] fn_ce;
  input wire [HB_NMEM-1:0] fn_we;
  input wire [HB_AW_SUM-1:0] fn_addr;
  input wire [HB_WAW_SUM-1:0] fn_waddr;
  input wire [HB_DW_SUM-1:0] fn_wdata;
  input wire [HB_DW_SUM-1:0] fn_bmask;
  output wire [HB_DW_SUM-1:0] fn_rdata;

  // Memory pins
  output wire [HB_NMEM-1:0] mem_ce;
  output wire [HB_NMEM-1:0] mem_we;
  output wire [HB_AW_SUM-1:0] mem_addr;
  output wire [HB_WAW_SUM-1:0] mem_waddr;
  output wire [HB_DW_SUM-1:0] mem_wdata;
  output wire [HB_DW_SUM-1:0] mem_bmask;
  input wire [HB_DW_SUM-1:0] mem_rdata;

  // Memory ownership
  output wire [HB_NMEM-1:0] own_req;
  input wire [HB_NMEM-1:0] own_gnt;
  output wire [HB_NMEM-1:0] own_intact;

  // Repair chain
  output wire rep_shift;
  output wire rep_update;
  output wire rep_capture;
  output wire [HB_NMEM-1:0] rep_sdi;
  input wire [HB_NMEM-1:0] rep_sdo;

  // Fuse macro
  output wire [HB_FUSE_AW-1:0] fuse_addr;
  output wire fuse_rd;
  input wire [31:0] fuse_rdata;
  output wire fuse_pgm;
  output wire [4:0] fuse_pgm_bit;
  input wire fuse_busy;

  // Register file outputs
  wire acc_cmd_start_p;
  wire acc_cmd_abort_p;
  wire acc_cmd_fuse_append_p;
  wire acc_cmd_repair_apply_p;
  wire [HB_RUN_ALG_W-1:0] acc_run_alg;
  wire [HB_RUN_USTART_W-1:0] acc_run_ustart;
  wire acc_run_log_en;
  wire acc_run_bira_en;
  wire acc_run_repair_en;
  wire [HB_NGRP-1:0] acc_group_en;
  wire [HB_NMEM-1:0] acc_mem_en;
  wire [15:0] acc_budget;
  wire [31:0] acc_wdog;
  wire [31:0] acc_safe_ctrl;
  wire [31:0] acc_safe_period;
  wire [HB_NMEM-1:0] acc_safe_mask;
  wire [15:0] acc_safe_gnt_to;
  wire acc_cmd_pend;
  wire acc_win_rd;
  wire acc_win_wr;
  wire [HB_REG_AW-1:0] acc_win_addr;
  wire [31:0] acc_win_wdata;
  wire [3:0] acc_win_strb;

  // Scheduler
  wire sched_seq_start_p;
  wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  wire [HB_PROG_AW-1:0] sched_seq_ustart;
  wire sched_seq_abort;
  wire sched_seq_transparent;
  wire sched_log_en;
  wire sched_bira_en;
  wire sched_bira_defer;
  wire [HB_NMEM-1:0] sched_lane_act;
  wire sched_por_tm;
  wire [HB_NMEM-1:0] sched_req;
  wire sched_clr_p;
  wire sched_busy;
  wire sched_done;
  wire sched_pass;
  wire sched_aborted;
  wire [1:0] sched_owner;
  wire [1:0] sched_group;
  wire sched_por_ran;
  wire [HB_NMEM-1:0] sched_mem_done;
  wire [HB_NMEM-1:0] sched_mem_skip;
  wire [HB_NMEM-1:0] sched_mem_unrep;
  wire [HB_NMEM-1:0] sched_mem_repaired;
  wire sched_fuse_load_p;
  wire sched_chain_start_p;
  wire sched_alloc_start_p;
  wire [HB_NMEM-1:0] sched_alloc_mask;
  wire sched_bira_clr_p;
  wire sched_repair_busy;
  wire [HB_ERR_W-1:0] sched_err_set;
  wire sched_safe_grant_p;
  wire [1:0] sched_image;
  wire [HB_NMEM-1:0] sched_session;
  wire [1:0] sched_spare_pass;
  wire sched_spare_clr_p;

  // Sequencer, lanes and log
  wire seq_busy;
  wire seq_done_p;
  wire seq_aborted;
  wire seq_err_prog_p;
  wire seq_progress;
  wire [HB_PROG_AW-1:0] seq_cur_elem;
  wire [31:0] seq_win_rdata;
  wire [31:0] log_win_rdata;
  wire [31:0] log_status;
  wire log_wait;
  wire log_err_p;
  wire port_err_any_s1;
  wire [4:0] port_err_mem_s1;
  wire [HB_NMEM-1:0] lane_window;
  wire [HB_NMEM-1:0] lane_fail;
  wire [HB_NMEM*HB_MS_COUNT_W-1:0] lane_fail_count;
  wire [HB_NMEM-1:0] lane_bira_busy;
  wire [HB_NMEM-1:0] lane_bira_fail;
  wire [HB_NMEM-1:0] lane_bira_defer;
  wire [HB_NMEM-1:0] lane_bira_unrep;
  wire [HB_NMEM*SPARES-1:0] lane_bira_new_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  wire [HB_NMEM*STORE_V-1:0] lane_bira_store_valid;
  wire [HB_NMEM*STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  wire [HB_NMEM*STORE_V*7-1:0] lane_bira_store_bit;
  wire [HB_NMEM-1:0] lane_sig_valid;
  wire [HB_DW_SUM-1:0] lane_sig_data;
  wire [HB_NMEM-1:0] lane_restore_done_p;
  wire [HB_NMEM*SPARES-1:0] lane_spare_tested;
  wire [HB_NMEM*2*SPARES-1:0] lane_spare_count;
  wire [HB_NMEM*SPARES-1:0] lane_spare_more;
  wire [HB_NMEM*2*SPARES*HB_TARGET_W-1:0] lane_spare_pos;
  wire [HB_NMEM*SPARES-1:0] lane_image1_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image1_target;
  wire [HB_NMEM*SPARES-1:0] lane_image2_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image2_target;

  // Repair table, fuse controller, chain and allocator
  wire fuse_load_done_p;
  wire fuse_loaded;
  wire fuse_err_p;
  wire [31:0] fuse_status;
  wire [31:0] fuse_win_rdata;
  wire [HB_NMEM*SPARES-1:0] fuse_tab_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] fuse_tab_target;
  wire rchain_busy;
  wire rchain_done_p;
  wire rchain_err_p;
  wire [4:0] repair_err_mem_q;
  wire alloc_busy;
  wire alloc_done_p;
  wire [HB_NMEM-1:0] alloc_new;
  wire [HB_NMEM-1:0] alloc_unrep;
  wire [31:0] regs_fuse_status;
  wire [HB_NMEM-1:0] tab_free_row;
  wire [HB_NMEM-1:0] tab_free_col;

  // In-field manager
  wire [31:0] safe_status;
  wire [HB_NMEM-1:0] safe_failed_set;
  wire [HB_NMEM-1:0] safe_skipped_set;
  wire safe_claim;
  wire [HB_NMEM-1:0] safe_lane_act;
  wire safe_seq_start_p;
  wire safe_seq_abort;
  wire safe_check_p;
  wire safe_restore_p;
  wire [HB_MISR_W-1:0] safe_check_mask;
  wire [HB_NMEM-1:0] safe_req;
  wire safe_err_safe_p;
  wire safe_err_gnt_p;

  // Engine inputs of the sequencer. The in-field client starts and stops the sequencer
  // itself while it holds the engine.
  wire seq_start_p = sched_seq_start_p | safe_seq_start_p;
  wire seq_abort = sched_seq_abort | safe_seq_abort;

  // BIST-domain reset, released on a clk edge. Only the crossing senders in hb_acc see the
  // pin itself, so they can refuse accesses as soon as it falls.
  wire bist_rst_n;

  hb_rst_sync u_rst_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(bist_rst_n)
  );

  assign own_req = sched_req | safe_req;

  // Error pulses and their memories
  wire [HB_ERR_W-1:0] err_set;
  wire [31:0] err_info;

  assign err_info = {19'd0, repair_err_mem_q, 3'd0, port_err_mem_s1};
  assign err_set = sched_err_set | ({{(HB_ERR_W - 1) {1'b0}}, port_err_any_s1} << HB_ERR_PORT) |
      ({{(HB_ERR_W - 1) {1'b0}}, seq_err_prog_p} << HB_ERR_PROG) |
      ({{(HB_ERR_W - 1) {1'b0}}, fuse_err_p} << HB_ERR_FUSE) |
      ({{(HB_ERR_W - 1) {1'b0}}, rchain_err_p} << HB_ERR_REPAIR) |
      ({{(HB_ERR_W - 1) {1'b0}}, log_err_p} << HB_ERR_LOG) |
      ({{(HB_ERR_W - 1) {1'b0}}, safe_err_safe_p} << HB_ERR_SAFE) |
      ({{(HB_ERR_W - 1) {1'b0}}, safe_err_gnt_p} << HB_ERR_GNT);

  // A load or broadcast of the scheduler's own counts as busy from its command to its end
  assign regs_fuse_status = fuse_status | ({31'd0, sched_repair_busy} << HB_FS_BUSY);

  hb_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .acc_rst_n(bist_rst_n),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pprot(pprot),
      .pstrb(pstrb),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .alarm(alarm),
      .acc_cmd_pend(acc_cmd_pend),
      .acc_cmd_start_p(acc_cmd_start_p),
      .acc_cmd_abort_p(acc_cmd_abort_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .acc_cmd_repair_apply_p(acc_cmd_repair_apply_p),
      .acc_run_alg(acc_run_alg),
      .acc_run_ustart(acc_run_ustart),
      .acc_run_log_en(acc_run_log_en),
      .acc_run_bira_en(acc_run_bira_en),
      .acc_run_repair_en(acc_run_repair_en),
      .acc_group_en(acc_group_en),
      .acc_mem_en(acc_mem_en),
      .acc_budget(acc_budget),
      .acc_wdog(acc_wdog),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .seq_win_rdata(seq_win_rdata),
      .log_win_rdata(log_win_rdata),
      .fuse_win_rdata(fuse_win_rdata),
      .sched_busy(sched_busy),
      .sched_done(sched_done),
      .sched_pass(sched_pass),
      .sched_aborted(sched_aborted),
      .sched_owner(sched_owner),
      .sched_group(sched_group),
      .sched_ready(ready),
      .sched_ready_pass(ready_pass),
      .sched_por_ran(sched_por_ran),
      .seq_cur_elem(seq_cur_elem),
      .err_set(err_set),
      .err_info(err_info),
      .mem_done(sched_mem_done),
      .mem_fail(lane_fail),
      .mem_skip(sched_mem_skip),
      .mem_unrep(sched_mem_unrep),
      .mem_repaired(sched_mem_repaired),
      .mem_fail_count(lane_fail_count),
      .log_status(log_status),
      .fuse_status(regs_fuse_status),
      .safe_status(safe_status),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .spare_tested(lane_spare_tested),
      .spare_count(lane_spare_count),
      .spare_more(lane_spare_more),
      .spare_pos(lane_spare_pos)
  );

  hb_sched u_sched (
      .clk(clk),
      .rst_n(bist_rst_n),
      .por_en(por_en),
      .por_repair_en(por_repair_en),
      .acc_cmd_start_p(acc_cmd_start_p),
      .acc_cmd_abort_p(acc_cmd_abort_p),
      .acc_run_alg(acc_run_alg),
      .acc_run_ustart(acc_run_ustart),
      .acc_run_log_en(acc_run_log_en),
      .acc_run_bira_en(acc_run_bira_en),
      .acc_run_repair_en(acc_run_repair_en),
      .acc_cmd_repair_apply_p(acc_cmd_repair_apply_p),
      .acc_group_en(acc_group_en),
      .acc_mem_en(acc_mem_en),
      .acc_budget(acc_budget),
      .acc_wdog(acc_wdog),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .acc_cmd_pend(acc_cmd_pend),
      .seq_busy(seq_busy),
      .seq_done_p(seq_done_p),
      .seq_aborted(seq_aborted),
      .seq_err_prog_p(seq_err_prog_p),
      .seq_progress(seq_progress),
      .lane_window(lane_window),
      .lane_fail(lane_fail),
      .own_gnt(own_gnt),
      .fuse_load_done_p(fuse_load_done_p),
      .fuse_loaded(fuse_loaded),
      .rchain_done_p(rchain_done_p),
      .rchain_busy(rchain_busy),
      .rchain_err_p(rchain_err_p),
      .alloc_done_p(alloc_done_p),
      .alloc_busy(alloc_busy),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_defer(lane_bira_defer),
      .lane_bira_busy(lane_bira_busy),
      .log_wait(log_wait),
      .lane_free_row(tab_free_row),
      .lane_free_col(tab_free_col),
      .sched_seq_start_p(sched_seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(sched_seq_abort),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_bira_defer(sched_bira_defer),
      .sched_lane_act(sched_lane_act),
      .sched_por_tm(sched_por_tm),
      .sched_req(sched_req),
      .sched_clr_p(sched_clr_p),
      .sched_busy(sched_busy),
      .sched_done(sched_done),
      .sched_pass(sched_pass),
      .sched_aborted(sched_aborted),
      .sched_owner(sched_owner),
      .sched_group(sched_group),
      .sched_ready(ready),
      .sched_ready_pass(ready_pass),
      .sched_por_ran(sched_por_ran),
      .sched_mem_done(sched_mem_done),
      .sched_mem_skip(sched_mem_skip),
      .sched_mem_unrep(sched_mem_unrep),
      .sched_mem_repaired(sched_mem_repaired),
      .sched_fuse_load_p(sched_fuse_load_p),
      .sched_chain_start_p(sched_chain_start_p),
      .sched_alloc_start_p(sched_alloc_start_p),
      .sched_alloc_mask(sched_alloc_mask),
      .sched_bira_clr_p(sched_bira_clr_p),
      .sched_repair_busy(sched_repair_busy),
      .sched_err_set(sched_err_set),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_image(sched_image),
      .sched_session(sched_session),
      .sched_spare_pass(sched_spare_pass),
      .sched_spare_clr_p(sched_spare_clr_p)
  );

  hb_safe u_safe (
      .clk(clk),
      .rst_n(bist_rst_n),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .sched_ready(ready),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_req(sched_req),
      .seq_done_p(seq_done_p),
      .own_gnt(own_gnt),
      .lane_window(lane_window),
      .lane_sig_valid(lane_sig_valid),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .safe_seq_start_p(safe_seq_start_p),
      .safe_seq_abort(safe_seq_abort),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask),
      .safe_req(safe_req),
      .own_intact(own_intact),
      .safe_err_safe_p(safe_err_safe_p),
      .safe_err_gnt_p(safe_err_gnt_p),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .safe_status(safe_status)
  );

  hb_engine u_engine (
      .clk(clk),
      .rst_n(bist_rst_n),
      .seq_start_p(seq_start_p),
      .seq_abort(seq_abort),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_bira_defer(sched_bira_defer),
      .sched_lane_act(sched_lane_act),
      .sched_por_tm(sched_por_tm),
      .sched_clr_p(sched_clr_p),
      .sched_bira_clr_p(sched_bira_clr_p),
      .sched_spare_pass(sched_spare_pass),
      .sched_spare_clr_p(sched_spare_clr_p),
      .sched_session(sched_session),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .seq_win_rdata(seq_win_rdata),
      .log_win_rdata(log_win_rdata),
      .seq_busy(seq_busy),
      .seq_done_p(seq_done_p),
      .seq_aborted(seq_aborted),
      .seq_err_prog_p(seq_err_prog_p),
      .seq_progress(seq_progress),
      .seq_cur_elem(seq_cur_elem),
      .log_status(log_status),
      .log_wait(log_wait),
      .log_err_p(log_err_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask),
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
      .own_req(own_req),
      .own_gnt(own_gnt),
      .lane_window(lane_window),
      .port_err_any_s1(port_err_any_s1),
      .port_err_mem_s1(port_err_mem_s1),
      .lane_fail(lane_fail),
      .lane_fail_count(lane_fail_count),
      .lane_bira_busy(lane_bira_busy),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_defer(lane_bira_defer),
      .lane_bira_unrep(lane_bira_unrep),
      .lane_bira_new_valid(lane_bira_new_valid),
      .lane_bira_new_target(lane_bira_new_target),
      .lane_bira_store_valid(lane_bira_store_valid),
      .lane_bira_store_row(lane_bira_store_row),
      .lane_bira_store_bit(lane_bira_store_bit),
      .lane_sig_valid(lane_sig_valid),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p),
      .lane_spare_tested(lane_spare_tested),
      .lane_spare_count(lane_spare_count),
      .lane_spare_more(lane_spare_more),
      .lane_spare_pos(lane_spare_pos),
      .lane_image1_valid(lane_image1_valid),
      .lane_image1_target(lane_image1_target),
      .lane_image2_valid(lane_image2_valid),
      .lane_image2_target(lane_image2_target)
  );

  hb_repair u_repair (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .sched_chain_start_p(sched_chain_start_p),
      .sched_alloc_start_p(sched_alloc_start_p),
      .sched_alloc_mask(sched_alloc_mask),
      .sched_image(sched_image),
      .sched_session(sched_session),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(fuse_win_rdata),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_unrep(lane_bira_unrep),
      .lane_bira_new_valid(lane_bira_new_valid),
      .lane_bira_new_target(lane_bira_new_target),
      .lane_bira_store_valid(lane_bira_store_valid),
      .lane_bira_store_row(lane_bira_store_row),
      .lane_bira_store_bit(lane_bira_store_bit),
      .lane_spare_tested(lane_spare_tested),
      .lane_spare_count(lane_spare_count),
      .lane_spare_more(lane_spare_more),
      .lane_spare_pos(lane_spare_pos),
      .lane_image1_valid(lane_image1_valid),
      .lane_image1_target(lane_image1_target),
      .lane_image2_valid(lane_image2_valid),
      .lane_image2_target(lane_image2_target),
      .fuse_load_done_p(fuse_load_done_p),
      .fuse_loaded(fuse_loaded),
      .fuse_err_p(fuse_err_p),
      .fuse_status(fuse_status),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .tab_free_row(tab_free_row),
      .tab_free_col(tab_free_col),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .repair_err_mem_q(repair_err_mem_q),
      .alloc_busy(alloc_busy),
      .alloc_done_p(alloc_done_p),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi(rep_sdi),
      .rep_sdo(rep_sdo),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

endmodule

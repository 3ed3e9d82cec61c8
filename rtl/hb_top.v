// Hillsboro-MBIST top level. One lane per memory, one shared sequencer and scheduler, the
// repair table with its fuse controller, chain and spare allocator, and the access unit that
// carries the TAP and APB into the BIST clock domain. The build is chosen by the hb_cfg.vh
// that the file list puts first on the include path.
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
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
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
  input wire [HB_DW_SUM-1:0] fn_wdata;
  input wire [HB_DW_SUM-1:0] fn_bmask;
  output wire [HB_DW_SUM-1:0] fn_rdata;

  // Memory pins
  output wire [HB_NMEM-1:0] mem_ce;
  output wire [HB_NMEM-1:0] mem_we;
  output wire [HB_AW_SUM-1:0] mem_addr;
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

  // Sequencer and its broadcast
  wire seq_busy;
  wire seq_done_p;
  wire seq_aborted;
  wire seq_err_prog_p;
  wire seq_progress;
  wire [HB_PROG_AW-1:0] seq_cur_elem;
  wire [31:0] seq_win_rdata;
  wire seq_bc_start;
  wire seq_bc_tag;
  wire seq_bc_run;
  wire seq_bc_abort;
  wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  wire seq_bc_dir;
  wire seq_bc_order;
  wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  wire [HB_EL_BG_W-1:0] seq_bc_bg;
  wire [15:0] seq_bc_hammer;
  wire [15:0] seq_bc_iter;
  wire [HB_NMEM-1:0] seq_bc_skip;
  wire [HB_PROG_AW-1:0] seq_bc_elem;
  wire seq_bc_transparent;
  wire seq_bc_log_en;
  wire seq_bc_bira_en;

  // Lanes
  wire [HB_NMEM-1:0] lane_tag;
  wire [HB_NMEM-1:0] lane_idle;
  wire [HB_NMEM-1:0] lane_window;
  wire [HB_NMEM-1:0] lane_port_err_p;
  wire [HB_NMEM-1:0] lane_fail;
  wire [HB_NMEM*HB_MS_COUNT_W-1:0] lane_fail_count;
  wire [HB_NMEM-1:0] lane_cmp_valid_s1;
  wire [HB_NMEM-1:0] lane_cmp_fail_s1;
  wire [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  wire [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  wire [HB_NMEM*HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  wire [HB_NMEM*HB_PROG_AW-1:0] lane_cmp_elem_s1;
  wire [HB_NMEM*16-1:0] lane_cmp_iter_s1;
  wire [HB_NMEM-1:0] lane_bira_busy;
  wire [HB_NMEM-1:0] lane_bira_fail;
  wire [HB_NMEM-1:0] lane_bira_unrep;
  wire [HB_NMEM*SPARES-1:0] lane_bira_new_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  wire [HB_NMEM*STORE_V-1:0] lane_bira_store_valid;
  wire [HB_NMEM*STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  wire [HB_NMEM*STORE_V*7-1:0] lane_bira_store_bit;
  wire [HB_NMEM-1:0] lane_log_hold;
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
  wire fuse_ctl_busy;
  wire fuse_loaded;
  wire fuse_err_p;
  wire [31:0] fuse_status;
  wire [31:0] fuse_win_rdata;
  wire [HB_NMEM*SPARES-1:0] fuse_tab_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] fuse_tab_target;
  wire [HB_NMEM*SPARES-1:0] fuse_tab_fused;
  wire rchain_busy;
  wire rchain_done_p;
  wire rchain_err_p;
  wire [4:0] rchain_err_mem;
  wire rep_sdi_first;
  wire alloc_wr_p;
  wire [4:0] alloc_wr_mem;
  wire [1:0] alloc_wr_spare;
  wire [HB_TARGET_W-1:0] alloc_wr_target;
  wire alloc_busy;
  wire alloc_done_p;
  wire [HB_NMEM-1:0] alloc_new;
  wire [HB_NMEM-1:0] alloc_unrep;
  wire [31:0] regs_fuse_status;
  wire [HB_NMEM*SPARES-1:0] chain_tab_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] chain_tab_target;
  wire [HB_NMEM-1:0] tab_free_row;
  wire [HB_NMEM-1:0] tab_free_col;

  // Diagnosis log
  wire [31:0] log_win_rdata;
  wire [31:0] log_status;
  wire log_wait;
  wire log_err_p;
  wire [HB_LS_COUNT_W-1:0] log_credit_free;
  wire log_credit_ret_p;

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

  wire [HB_ERR_W-1:0] err_set;
  wire [31:0] err_info;
  reg port_err_any_s1;
  reg [4:0] port_err_mem_s1;
  reg [4:0] repair_err_mem_q;

  // Repair chain runs through the memories in index order
  genvar chain_index;
  assign rep_sdi[0] = rep_sdi_first;
  generate
    for (chain_index = 1; chain_index < HB_NMEM; chain_index = chain_index + 1) begin : g_chain
      assign rep_sdi[chain_index] = rep_sdo[chain_index-1];
    end
  endgenerate

  assign own_req = sched_req | safe_req;

  // Chain source and free spares per memory
  // Memories of the session take the test image of the scheduler's step, every other memory
  // its table entries.
  genvar source_index;
  generate
    for (source_index = 0; source_index < HB_NMEM; source_index = source_index + 1) begin : g_source
      localparam integer FIRST = SPARES * source_index;
      localparam integer WIDE = SPARES * HB_TARGET_W;
      wire take_image1 = sched_session[source_index] & (sched_image == 2'd1);
      wire take_image2 = sched_session[source_index] & (sched_image == 2'd2);

      assign chain_tab_valid[FIRST+:SPARES] = take_image1 ? lane_image1_valid[FIRST+:SPARES] :
          take_image2 ? lane_image2_valid[FIRST+:SPARES] : fuse_tab_valid[FIRST+:SPARES];
      assign chain_tab_target[WIDE*source_index+:WIDE] = take_image1 ?
          lane_image1_target[WIDE*source_index+:WIDE] : take_image2 ?
          lane_image2_target[WIDE*source_index+:WIDE] : fuse_tab_target[WIDE*source_index+:WIDE];
      assign tab_free_row[source_index] = ~&fuse_tab_valid[FIRST+:HB_SPARE_ROWS];
      if (HB_SPARE_COLS > 0) begin : g_cols
        assign tab_free_col[source_index] = ~&fuse_tab_valid[FIRST+HB_SPARE_ROWS+:HB_SPARE_COLS];
      end else begin : g_no_cols
        assign tab_free_col[source_index] = 1'b0;
      end
    end
  endgenerate

  // Outputs that no unit reads
  wire top_unused = ^{fuse_ctl_busy, fuse_tab_fused, lane_cmp_valid_s1};

  // Port errors
  always @(posedge clk or negedge bist_rst_n) begin : b_port_index
    integer port_index;
    if (!bist_rst_n) begin
      port_err_any_s1 <= 1'b0;
      port_err_mem_s1 <= 5'd0;
    end else begin
      port_err_any_s1 <= |lane_port_err_p;
      if (|lane_port_err_p) begin
        for (port_index = HB_NMEM - 1; port_index >= 0; port_index = port_index - 1) begin
          if (lane_port_err_p[port_index]) port_err_mem_s1 <= port_index[4:0];
        end
      end
    end
  end

  // Repair readback errors
  always @(posedge clk or negedge bist_rst_n) begin
    if (!bist_rst_n) repair_err_mem_q <= 5'd0;
    else if (rchain_err_p) repair_err_mem_q <= rchain_err_mem;
  end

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

  hb_fuse u_fuse (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(fuse_ctl_busy),
      .fuse_loaded(fuse_loaded),
      .fuse_err_p(fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .fuse_tab_fused(fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(fuse_win_rdata),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

  hb_rchain u_rchain (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(chain_tab_valid),
      .fuse_tab_target(chain_tab_target),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi_first(rep_sdi_first),
      .rep_sdo_last(rep_sdo[HB_NMEM-1]),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .rchain_err_mem(rchain_err_mem)
  );

  hb_bira_alloc u_alloc (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_alloc_start_p(sched_alloc_start_p),
      .sched_alloc_mask(sched_alloc_mask),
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
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .alloc_busy(alloc_busy),
      .alloc_done_p(alloc_done_p),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep)
  );

  hb_seq u_seq (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_seq_start_p(seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(seq_abort),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_lane_act(sched_lane_act),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .seq_win_rdata(seq_win_rdata),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle),
      .seq_busy(seq_busy),
      .seq_done_p(seq_done_p),
      .seq_aborted(seq_aborted),
      .seq_err_prog_p(seq_err_prog_p),
      .seq_progress(seq_progress),
      .seq_cur_elem(seq_cur_elem),
      .seq_bc_start(seq_bc_start),
      .seq_bc_tag(seq_bc_tag),
      .seq_bc_run(seq_bc_run),
      .seq_bc_abort(seq_bc_abort),
      .seq_bc_ops(seq_bc_ops),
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
      .seq_bc_bira_en(seq_bc_bira_en)
  );

  // One lane per memory
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < HB_NMEM; lane_index = lane_index + 1) begin : g_lane
      localparam integer AOFF = HB_MEM_AOFF[16*lane_index+:16];
      localparam integer DOFF = HB_MEM_DOFF[16*lane_index+:16];
      localparam integer AW = HB_MEM_AW[16*lane_index+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane_index+:16];

      hb_lane #(
          .LANE(lane_index)
      ) u_lane (
          .clk(clk),
          .rst_n(bist_rst_n),
          .seq_bc_start(seq_bc_start),
          .seq_bc_tag(seq_bc_tag),
          .seq_bc_run(seq_bc_run),
          .seq_bc_abort(seq_bc_abort),
          .seq_bc_ops(seq_bc_ops),
          .seq_bc_nops(seq_bc_nops),
          .seq_bc_dir(seq_bc_dir),
          .seq_bc_order(seq_bc_order),
          .seq_bc_amode(seq_bc_amode),
          .seq_bc_bg(seq_bc_bg),
          .seq_bc_hammer(seq_bc_hammer),
          .seq_bc_iter(seq_bc_iter),
          .seq_bc_skip(seq_bc_skip[lane_index]),
          .seq_bc_elem(seq_bc_elem),
          .seq_bc_transparent(seq_bc_transparent),
          .seq_bc_log_en(seq_bc_log_en),
          .seq_bc_bira_en(seq_bc_bira_en),
          .sched_lane_act(sched_lane_act[lane_index]),
          .sched_por_tm(sched_por_tm),
          .own_req(own_req[lane_index]),
          .own_gnt(own_gnt[lane_index]),
          .sched_clr_p(sched_clr_p),
          .sched_bira_clr_p(sched_bira_clr_p),
          .lane_tab_valid(fuse_tab_valid[SPARES*lane_index+:SPARES]),
          .lane_tab_target(fuse_tab_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .log_credit_free(log_credit_free),
          .log_credit_ret_p(log_credit_ret_p),
          .fn_ce(fn_ce[lane_index]),
          .fn_we(fn_we[lane_index]),
          .fn_addr(fn_addr[AOFF+:AW]),
          .fn_wdata(fn_wdata[DOFF+:DW]),
          .fn_bmask(fn_bmask[DOFF+:DW]),
          .fn_rdata(fn_rdata[DOFF+:DW]),
          .mem_ce(mem_ce[lane_index]),
          .mem_we(mem_we[lane_index]),
          .mem_addr(mem_addr[AOFF+:AW]),
          .mem_wdata(mem_wdata[DOFF+:DW]),
          .mem_bmask(mem_bmask[DOFF+:DW]),
          .mem_rdata(mem_rdata[DOFF+:DW]),
          .lane_tag(lane_tag[lane_index]),
          .lane_idle(lane_idle[lane_index]),
          .lane_window(lane_window[lane_index]),
          .lane_port_err_p(lane_port_err_p[lane_index]),
          .lane_fail(lane_fail[lane_index]),
          .lane_fail_count(lane_fail_count[HB_MS_COUNT_W*lane_index+:HB_MS_COUNT_W]),
          .lane_cmp_valid_s1(lane_cmp_valid_s1[lane_index]),
          .lane_cmp_fail_s1(lane_cmp_fail_s1[lane_index]),
          .lane_cmp_bits_s1(lane_cmp_bits_s1[DOFF+:DW]),
          .lane_cmp_addr_s1(lane_cmp_addr_s1[AOFF+:AW]),
          .lane_cmp_op_s1(lane_cmp_op_s1[HB_EL_NOPS_W*lane_index+:HB_EL_NOPS_W]),
          .lane_cmp_elem_s1(lane_cmp_elem_s1[HB_PROG_AW*lane_index+:HB_PROG_AW]),
          .lane_cmp_iter_s1(lane_cmp_iter_s1[16*lane_index+:16]),
          .lane_bira_busy(lane_bira_busy[lane_index]),
          .lane_bira_fail(lane_bira_fail[lane_index]),
          .lane_bira_unrep(lane_bira_unrep[lane_index]),
          .lane_bira_new_valid(lane_bira_new_valid[SPARES*lane_index+:SPARES]),
          .lane_bira_new_target(
              lane_bira_new_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .lane_bira_store_valid(lane_bira_store_valid[STORE_V*lane_index+:STORE_V]),
          .lane_bira_store_row(
              lane_bira_store_row[STORE_V*HB_TARGET_W*lane_index+:STORE_V*HB_TARGET_W]),
          .lane_bira_store_bit(lane_bira_store_bit[STORE_V*7*lane_index+:STORE_V*7]),
          .lane_log_hold(lane_log_hold[lane_index]),
          .safe_check_p(safe_check_p),
          .safe_restore_p(safe_restore_p),
          .safe_check_mask(safe_check_mask[DW-1:0]),
          .lane_sig_valid(lane_sig_valid[lane_index]),
          .lane_sig_data(lane_sig_data[DOFF+:DW]),
          .lane_restore_done_p(lane_restore_done_p[lane_index]),
          .sched_spare_pass(sched_spare_pass),
          .sched_spare_clr_p(sched_spare_clr_p & sched_session[lane_index]),
          .lane_spare_tested(lane_spare_tested[SPARES*lane_index+:SPARES]),
          .lane_spare_count(lane_spare_count[2*SPARES*lane_index+:2*SPARES]),
          .lane_spare_more(lane_spare_more[SPARES*lane_index+:SPARES]),
          .lane_spare_pos(lane_spare_pos[2*SPARES*HB_TARGET_W*lane_index+:2*SPARES*HB_TARGET_W]),
          .lane_image1_valid(lane_image1_valid[SPARES*lane_index+:SPARES]),
          .lane_image1_target(
              lane_image1_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .lane_image2_valid(lane_image2_valid[SPARES*lane_index+:SPARES]),
          .lane_image2_target(lane_image2_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W])
      );
    end
  endgenerate

  hb_log u_log (
      .clk(clk),
      .rst_n(bist_rst_n),
      .sched_clr_p(sched_clr_p),
      .sched_log_en(sched_log_en),
      .sched_lane_act(sched_lane_act),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .lane_cmp_op_s1(lane_cmp_op_s1),
      .lane_cmp_elem_s1(lane_cmp_elem_s1),
      .lane_cmp_iter_s1(lane_cmp_iter_s1),
      .lane_log_hold(lane_log_hold),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .log_win_rdata(log_win_rdata),
      .log_status(log_status),
      .log_wait(log_wait),
      .log_err_p(log_err_p),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p)
  );

endmodule

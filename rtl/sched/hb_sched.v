// Scheduler of the engine. It gives the sequencer and lanes to one client at a time and runs
// the power-on sequence, manufacturing runs and the repair commands itself. The run steps in
// hb_sched_run, and hb_sched_pack works out the next session under the power budget while
// the current one runs. Here we gather the aborts, the watchdog and the error pulses around
// them.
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
    acc_run_repair_en,
    acc_cmd_repair_apply_p,
    acc_group_en,
    acc_mem_en,
    acc_budget,
    acc_wdog,
    safe_claim,
    safe_lane_act,
    acc_cmd_pend,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_progress,
    lane_window,
    lane_fail,
    own_gnt,
    fuse_load_done_p,
    fuse_loaded,
    rchain_done_p,
    rchain_busy,
    rchain_err_p,
    alloc_done_p,
    alloc_busy,
    alloc_new,
    alloc_unrep,
    lane_bira_fail,
    lane_bira_defer,
    lane_bira_busy,
    log_wait,
    lane_free_row,
    lane_free_col,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_bira_defer,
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
    sched_mem_unrep,
    sched_mem_repaired,
    sched_fuse_load_p,
    sched_chain_start_p,
    sched_alloc_start_p,
    sched_alloc_mask,
    sched_bira_clr_p,
    sched_repair_busy,
    sched_err_set,
    sched_safe_grant_p,
    sched_image,
    sched_session,
    sched_spare_pass,
    sched_spare_clr_p
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam [HB_NMEM-1:0] MEM_ALL = {HB_NMEM{1'b1}};
  localparam [15:0] BUDGET_UNLIMITED = 16'hFFFF;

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
  input wire acc_run_repair_en;
  input wire acc_cmd_repair_apply_p;
  input wire [HB_NGRP-1:0] acc_group_en;
  input wire [HB_NMEM-1:0] acc_mem_en;
  input wire [15:0] acc_budget;
  input wire [31:0] acc_wdog;
  input wire safe_claim;
  input wire [HB_NMEM-1:0] safe_lane_act;
  input wire acc_cmd_pend;
  input wire seq_busy;
  input wire seq_done_p;
  input wire seq_aborted;
  input wire seq_err_prog_p;
  input wire seq_progress;
  input wire [HB_NMEM-1:0] lane_window;
  input wire [HB_NMEM-1:0] lane_fail;
  input wire [HB_NMEM-1:0] own_gnt;
  input wire fuse_load_done_p;
  input wire fuse_loaded;
  input wire rchain_done_p;
  input wire rchain_busy;
  input wire rchain_err_p;
  input wire alloc_done_p;
  input wire alloc_busy;
  input wire [HB_NMEM-1:0] alloc_new;
  input wire [HB_NMEM-1:0] alloc_unrep;
  input wire [HB_NMEM-1:0] lane_bira_fail;
  input wire [HB_NMEM-1:0] lane_bira_defer;
  input wire [HB_NMEM-1:0] lane_bira_busy;
  input wire log_wait;
  input wire [HB_NMEM-1:0] lane_free_row;
  input wire [HB_NMEM-1:0] lane_free_col;
  output wire sched_seq_start_p;
  output wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  output wire [HB_PROG_AW-1:0] sched_seq_ustart;
  output wire sched_seq_abort;
  output wire sched_seq_transparent;
  output wire sched_log_en;
  output wire sched_bira_en;
  output wire sched_bira_defer;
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
  output wire [HB_NMEM-1:0] sched_mem_unrep;
  output wire [HB_NMEM-1:0] sched_mem_repaired;
  output wire sched_fuse_load_p;
  output wire sched_chain_start_p;
  output wire sched_alloc_start_p;
  output wire [HB_NMEM-1:0] sched_alloc_mask;
  output wire sched_bira_clr_p;
  output wire sched_repair_busy;
  output wire [HB_ERR_W-1:0] sched_err_set;
  output wire sched_safe_grant_p;
  output wire [1:0] sched_image;
  output wire [HB_NMEM-1:0] sched_session;
  output wire [1:0] sched_spare_pass;
  output wire sched_spare_clr_p;

  reg window_all_q;
  reg release_q;
  reg release_seen_q;
  reg fail_any_q;
  reg [31:0] wdog_count_q;
  reg wdog_expired_q;
  reg [HB_ERR_W-1:0] err_set_q;
  reg bira_busy_any_q;

  wire [HB_NMEM-1:0] group_on;
  wire [HB_NMEM-1:0] heavy;
  wire [HB_NMEM-1:0] skip_mask;
  wire start_ok;
  wire issue;
  wire run_mfg;
  wire run_active;
  wire run_strap;
  wire run_window;
  wire tally_decide;
  wire [HB_NMEM-1:0] lane_act_q;
  wire run_abort_q;
  wire skip_check_q;
  wire tally_any_unrep_q;
  wire cmd_abort;
  wire release_abort;
  wire wdog_abort;
  wire abort_now;
  wire wdog_count_en;
  wire wdog_activity;

  wire pack_init_p;
  wire [HB_NMEM-1:0] pack_init_mask;
  wire [15:0] pack_init_budget;
  wire pack_init_single;
  wire pack_take_p;
  wire pack_valid;
  wire pack_found;
  wire [HB_NMEM-1:0] pack_session;
  wire [1:0] pack_group;

  // Per-memory group enable and budget check
  genvar mem;
  generate
    for (mem = 0; mem < HB_NMEM; mem = mem + 1) begin : g_mem
      localparam integer GROUP = {16'd0, HB_MEM_GROUP[16*mem+:16]};
      assign group_on[mem] = acc_group_en[GROUP];
      assign heavy[mem] = HB_MEM_WEIGHT[16*mem+:16] > acc_budget;
    end
  endgenerate

  // Enabled memories over the budget are skipped and reported
  assign skip_mask = acc_mem_en & group_on & heavy;

  // Abort sources
  assign cmd_abort = acc_cmd_abort_p & run_mfg;
  assign release_abort = release_q & run_mfg;
  assign wdog_abort = wdog_expired_q;
  assign abort_now = run_active & (cmd_abort | release_abort | wdog_abort);

  // Packer
  assign pack_init_p = (run_strap & por_en) | start_ok;
  assign pack_init_mask = run_strap ? MEM_ALL : acc_mem_en & group_on & ~heavy;
  assign pack_init_budget = run_strap ? BUDGET_UNLIMITED : acc_budget;
  assign pack_init_single = ~run_strap & acc_run_log_en;
  assign pack_take_p = issue;

  hb_sched_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .pack_init_p(pack_init_p),
      .pack_init_mask(pack_init_mask),
      .pack_init_budget(pack_init_budget),
      .pack_init_single(pack_init_single),
      .pack_take_p(pack_take_p),
      .pack_valid(pack_valid),
      .pack_found(pack_found),
      .pack_session(pack_session),
      .pack_group(pack_group)
  );

  hb_sched_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .por_en(por_en),
      .por_repair_en(por_repair_en),
      .acc_cmd_start_p(acc_cmd_start_p),
      .acc_run_alg(acc_run_alg),
      .acc_run_ustart(acc_run_ustart),
      .acc_run_log_en(acc_run_log_en),
      .acc_run_bira_en(acc_run_bira_en),
      .acc_run_repair_en(acc_run_repair_en),
      .acc_cmd_repair_apply_p(acc_cmd_repair_apply_p),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .acc_cmd_pend(acc_cmd_pend),
      .seq_busy(seq_busy),
      .seq_done_p(seq_done_p),
      .seq_aborted(seq_aborted),
      .seq_err_prog_p(seq_err_prog_p),
      .own_gnt(own_gnt),
      .fuse_load_done_p(fuse_load_done_p),
      .fuse_loaded(fuse_loaded),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .alloc_done_p(alloc_done_p),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_defer(lane_bira_defer),
      .lane_free_row(lane_free_row),
      .lane_free_col(lane_free_col),
      .skip_mask(skip_mask),
      .abort_now(abort_now),
      .release_abort(release_abort),
      .wdog_abort(wdog_abort),
      .pack_valid(pack_valid),
      .pack_found(pack_found),
      .pack_session(pack_session),
      .pack_group(pack_group),
      .window_all_q(window_all_q),
      .fail_any_q(fail_any_q),
      .bira_busy_any_q(bira_busy_any_q),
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
      .sched_ready(sched_ready),
      .sched_ready_pass(sched_ready_pass),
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
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_image(sched_image),
      .sched_session(sched_session),
      .sched_spare_pass(sched_spare_pass),
      .sched_spare_clr_p(sched_spare_clr_p),
      .start_ok(start_ok),
      .issue(issue),
      .run_mfg(run_mfg),
      .run_active(run_active),
      .run_strap(run_strap),
      .run_window(run_window),
      .tally_decide(tally_decide),
      .lane_act_q(lane_act_q),
      .run_abort_q(run_abort_q),
      .skip_check_q(skip_check_q),
      .tally_any_unrep_q(tally_any_unrep_q)
  );

  // Window, release and fail summaries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_all_q <= 1'b0;
      release_q <= 1'b0;
      release_seen_q <= 1'b0;
      fail_any_q <= 1'b0;
      bira_busy_any_q <= 1'b0;
    end else begin
      window_all_q <= run_window & (&(lane_window | ~lane_act_q));
      release_q <= |(sched_req & lane_window & ~own_gnt);
      release_seen_q <= release_q;
      fail_any_q <= |(lane_fail & ~sched_mem_repaired);
      bira_busy_any_q <= |lane_bira_busy;
    end
  end

  // Progress watchdog
  assign wdog_count_en = run_active & ~run_abort_q & (acc_wdog != 32'd0);
  assign wdog_activity = seq_progress | log_wait | bira_busy_any_q | alloc_busy | rchain_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_count_q   <= 32'd0;
      wdog_expired_q <= 1'b0;
    end else begin
      if (~wdog_count_en | wdog_activity) wdog_count_q <= 32'd0;
      else wdog_count_q <= wdog_count_q + 32'd1;
      wdog_expired_q <= wdog_count_en & ~abort_now & (wdog_count_q >= acc_wdog);
    end
  end

  // Error pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_set_q <= {HB_ERR_W{1'b0}};
    end else begin
      err_set_q <= {HB_ERR_W{1'b0}};
      err_set_q[HB_ERR_BUDGET] <= skip_check_q & (|sched_mem_skip);
      err_set_q[HB_ERR_RELEASE] <= release_q & ~release_seen_q & run_mfg & run_active;
      err_set_q[HB_ERR_WDOG] <= wdog_abort & run_active & ~run_abort_q;
      err_set_q[HB_ERR_UNREP] <= tally_decide & tally_any_unrep_q;
    end
  end

  assign sched_err_set = err_set_q;

endmodule

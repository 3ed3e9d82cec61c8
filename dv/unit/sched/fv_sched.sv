// Formal harness of hb_sched: one client, held sessions, the watchdog bound and the repair
// passes
module fv_sched (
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
    lane_free_col
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam [2:0] PASS_LIMIT = HB_SPARE_ROWS + HB_SPARE_COLS + 1;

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
  wire sched_ready;
  wire sched_ready_pass;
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

  hb_sched dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .lane_free_row(lane_free_row),
      .lane_free_col(lane_free_col),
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
      .sched_err_set(sched_err_set),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_image(sched_image),
      .sched_session(sched_session),
      .sched_spare_pass(sched_spare_pass),
      .sched_spare_clr_p(sched_spare_clr_p)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // The watchdog limit is a register that holds still through a run, and is kept small
  reg [31:0] fv_wdog_q;
  always @(posedge clk) fv_wdog_q <= acc_wdog;

  always @(*) begin
    assume (acc_wdog[31:4] == 28'd0);
    if (sched_busy) assume (acc_wdog == fv_wdog_q);
  end

  // The register file accepts a command a cycle before its pulse, only while the engine is
  // free, and shows it as pending in both cycles
  reg fv_pend_q;
  reg fv_free_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pend_q <= 1'b0;
      fv_free_q <= 1'b0;
    end else begin
      fv_pend_q <= acc_cmd_pend;
      fv_free_q <= sched_owner == HB_OWN_NONE && !sched_busy && sched_ready;
    end
  end

  always @(*) begin
    if (acc_cmd_start_p || acc_cmd_repair_apply_p) assume (acc_cmd_pend && fv_pend_q && fv_free_q);
    assume (!(acc_cmd_start_p && acc_cmd_repair_apply_p));
  end

  // Session of the sequencer, from its start pulse to its end
  reg fv_running_q;
  reg [HB_NMEM-1:0] fv_act_q;
  reg [HB_NMEM-1:0] fv_req_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_running_q <= 1'b0;
      fv_act_q <= {HB_NMEM{1'b0}};
      fv_req_q <= {HB_NMEM{1'b0}};
    end else begin
      if (sched_seq_start_p) fv_running_q <= 1'b1;
      else if (seq_done_p || seq_err_prog_p) fv_running_q <= 1'b0;
      fv_act_q <= sched_lane_act;
      fv_req_q <= sched_req;
    end
  end

  // The sequencer ends only a session it has been started on
  always @(*) begin
    if ((seq_done_p || seq_err_prog_p) && sched_owner != HB_OWN_SAFE) assume (fv_running_q);
  end

  // A lane sets its window flag only over a request of the cycle before
  always @(*) begin
    if (sched_owner != HB_OWN_SAFE) assume ((lane_window & ~fv_req_q) == {HB_NMEM{1'b0}});
  end

  // Cycles of a manufacturing run without activity, until an abort has been asked for
  reg fv_bira_busy_q;
  reg fv_stopped_q;
  reg [5:0] fv_idle_q;
  wire fv_activity = seq_progress || log_wait || (lane_bira_busy != {HB_NMEM{1'b0}}) ||
      fv_bira_busy_q || alloc_busy || rchain_busy;
  wire fv_mfg = sched_busy && (sched_owner == HB_OWN_MFG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_bira_busy_q <= 1'b0;
      fv_stopped_q <= 1'b0;
      fv_idle_q <= 6'd0;
    end else begin
      fv_bira_busy_q <= lane_bira_busy != {HB_NMEM{1'b0}};
      if (!fv_mfg) fv_stopped_q <= 1'b0;
      else if (acc_cmd_abort_p || sched_seq_abort || sched_err_set[HB_ERR_WDOG] ||
               sched_err_set[HB_ERR_RELEASE]) begin
        fv_stopped_q <= 1'b1;
      end
      if (!fv_mfg || fv_activity || fv_stopped_q || acc_wdog == 32'd0) fv_idle_q <= 6'd0;
      else if (fv_idle_q != 6'd63) fv_idle_q <= fv_idle_q + 6'd1;
    end
  end

  // A test image stays in the memories from the start of its broadcast to the start of the
  // next table broadcast
  reg fv_image_q;
  reg fv_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_image_q <= 1'b0;
      fv_ready_q <= 1'b0;
    end else begin
      if (sched_chain_start_p) fv_image_q <= sched_image != 2'd0;
      fv_ready_q <= sched_ready;
    end
  end

  // Analysed passes of the current session, the memories that got an entry in it, and last
  // cycle's repaired set. A new session mask or a run start begins a session.
  reg [HB_NMEM-1:0] fv_session_q;
  reg [2:0] fv_passes_q;
  reg [HB_NMEM-1:0] fv_entry_q;
  reg [HB_NMEM-1:0] fv_repaired_q;
  wire fv_new_session = sched_clr_p || sched_session != fv_session_q;
  wire fv_pass_start = sched_seq_start_p && sched_spare_pass == 2'd0 &&
      sched_owner != HB_OWN_SAFE;
  wire [2:0] fv_passes_before = fv_new_session ? 3'd0 : fv_passes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_session_q <= {HB_NMEM{1'b0}};
      fv_passes_q <= 3'd0;
      fv_entry_q <= {HB_NMEM{1'b0}};
      fv_repaired_q <= {HB_NMEM{1'b0}};
    end else begin
      fv_session_q <= sched_session;
      fv_repaired_q <= sched_mem_repaired;
      if (fv_pass_start && fv_passes_before != 3'd7) fv_passes_q <= fv_passes_before + 3'd1;
      else fv_passes_q <= fv_passes_before;
      fv_entry_q <= (fv_new_session ? {HB_NMEM{1'b0}} : fv_entry_q) |
          ({HB_NMEM{alloc_done_p}} & alloc_new & sched_alloc_mask);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      // Pair-read fails are deferred only in the first analysed pass of a session, a session
      // has at most R+C+2 analysed passes, and a memory is repaired only after an entry in
      // its session
      if (sched_bira_defer) assert (sched_bira_en);
      if (fv_pass_start && sched_bira_defer) assert (fv_passes_before == 3'd0);
      if (fv_pass_start) assert (fv_passes_before <= PASS_LIMIT);
      assert ((sched_mem_repaired & ~fv_repaired_q & ~fv_entry_q) == {HB_NMEM{1'b0}});

      // One client: the in-field claim is granted only to a free engine, never against a
      // run accepted in the same cycle, and a held claim sees no run of the scheduler
      if (sched_safe_grant_p)
        assert (sched_owner == HB_OWN_NONE && !sched_busy &&
                                      sched_req == {HB_NMEM{1'b0}} && !acc_cmd_start_p);
      if (sched_owner == HB_OWN_SAFE)
        assert (!sched_busy && sched_req == {HB_NMEM{1'b0}} &&
                                              !sched_seq_start_p && !sched_fuse_load_p &&
                                              !sched_chain_start_p && !sched_alloc_start_p &&
                                              sched_lane_act == safe_lane_act);
      if (sched_req != {HB_NMEM{1'b0}}) assert (sched_owner == HB_OWN_MFG);

      // A running session keeps its memories, and every one of them stays requested
      if (fv_running_q && sched_owner == HB_OWN_MFG) begin
        assert (sched_lane_act == fv_act_q);
        assert ((sched_lane_act & ~sched_req) == {HB_NMEM{1'b0}});
        assert ((fv_req_q & ~sched_req) == {HB_NMEM{1'b0}});
      end

      // Spare-test passes run without the log and the analysis, on session memories only,
      // and requests fall and ready rises only with the table in the memories
      if (sched_spare_pass != 2'd0)
        assert (!sched_log_en && !sched_bira_en && (sched_lane_act & ~sched_session) == 0);
      if ((fv_req_q & ~sched_req) != {HB_NMEM{1'b0}}) assert (!fv_image_q);
      if (sched_ready && !fv_ready_q) assert (!fv_image_q);

      // ERR.WDOG within 3 cycles of the count reaching WDOG
      if (fv_mfg) assert ({26'd0, fv_idle_q} <= acc_wdog + 32'd3);
    end
  end

endmodule

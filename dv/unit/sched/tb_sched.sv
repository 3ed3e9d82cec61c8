// Unit test of hb_sched with a behavioral sequencer, lanes, memory owners, fuse controller,
// repair chain and spare allocator

module tb_sched;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int NG = HB_NGRP;
  localparam int TIMEOUT = 20000;
  localparam int SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int PASS_LIMIT = SPARES + 1;
  localparam int NEVER = 1000;

  typedef logic [NM-1:0] mask_t;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic por_en;
  logic por_repair_en;
  logic acc_cmd_start_p;
  logic acc_cmd_abort_p;
  logic [HB_RUN_ALG_W-1:0] acc_run_alg;
  logic [HB_RUN_USTART_W-1:0] acc_run_ustart;
  logic acc_run_log_en;
  logic acc_run_bira_en;
  logic acc_run_repair_en;
  logic acc_cmd_repair_apply_p;
  logic [NG-1:0] acc_group_en;
  mask_t acc_mem_en;
  logic [15:0] acc_budget;
  logic [31:0] acc_wdog;
  logic safe_claim;
  mask_t safe_lane_act;
  logic sched_safe_grant_p;
  logic seq_busy;
  logic seq_done_p;
  logic seq_aborted;
  logic seq_err_prog_p;
  logic seq_progress;
  mask_t lane_window;
  mask_t lane_fail;
  mask_t own_gnt;
  logic fuse_load_done_p;
  logic fuse_loaded;
  logic rchain_done_p;
  logic rchain_busy;
  logic rchain_err_p;
  logic alloc_done_p;
  logic alloc_busy;
  mask_t alloc_new;
  mask_t alloc_unrep;
  mask_t lane_bira_fail;
  mask_t lane_bira_defer;
  mask_t lane_bira_busy;
  logic sched_seq_start_p;
  logic [HB_RUN_ALG_W-1:0] sched_seq_alg;
  logic [HB_PROG_AW-1:0] sched_seq_ustart;
  logic sched_seq_abort;
  logic sched_seq_transparent;
  logic sched_log_en;
  logic sched_bira_en;
  logic sched_bira_defer;
  mask_t sched_lane_act;
  logic sched_por_tm;
  mask_t sched_req;
  logic sched_clr_p;
  logic sched_busy;
  logic sched_done;
  logic sched_pass;
  logic sched_aborted;
  logic [1:0] sched_owner;
  logic [1:0] sched_group;
  logic sched_ready;
  logic sched_ready_pass;
  logic sched_por_ran;
  mask_t sched_mem_done;
  mask_t sched_mem_skip;
  mask_t sched_mem_unrep;
  mask_t sched_mem_repaired;
  logic sched_fuse_load_p;
  logic sched_chain_start_p;
  logic sched_alloc_start_p;
  mask_t sched_alloc_mask;
  logic sched_bira_clr_p;
  logic sched_repair_busy;
  logic [HB_ERR_W-1:0] sched_err_set;
  mask_t lane_free_row;
  mask_t lane_free_col;
  logic [1:0] sched_image;
  mask_t sched_session;
  logic [1:0] sched_spare_pass;
  logic sched_spare_clr_p;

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
      .acc_cmd_pend(1'b0),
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
      .log_wait(1'b0),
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

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Memory table
  function automatic int weight_of(input int index);
    return int'(HB_MEM_WEIGHT[16*index+:16]);
  endfunction

  function automatic int group_of(input int index);
    return int'(HB_MEM_GROUP[16*index+:16]);
  endfunction

  function automatic mask_t members_of(input int group);
    mask_t members = '0;
    for (int index = 0; index < NM; index++) begin
      if (group_of(index) == group) members[index] = 1'b1;
    end
    return members;
  endfunction

  // Knobs read by the behavioral models
  int gnt_delay_max = 4;
  int seq_len_min = 5;
  int seq_len_max = 40;
  mask_t never_gnt = '0;
  mask_t hold_gnt = '0;
  mask_t release_mem = '0;
  int release_after = 0;
  mask_t fail_inject = '0;
  int stall_session = -1;
  int stall_cycles = 0;
  int prog_err_session = -1;

  // Repair knobs: a memory of fail_inject fails its first fail_passes passes, and the
  // allocation after pass unrep_at finds it unrepairable. Its pair reads fail in its first
  // pair_passes passes, which the lane defers while the scheduler asks for it.
  int fail_passes[NM];
  int pair_passes[NM];
  int unrep_at[NM];
  int spares_start[NM];
  int load_len_max = 20;
  int chain_len_max = 30;
  int alloc_len_max = 12;
  int bira_busy_max = 5;
  bit chain_err_inject = 1'b0;
  int bira_mode = 2;

  // Cycle count and event history
  int cycle = 0;
  mask_t seen_act[$];
  int seen_group[$];
  int seen_alg[$];
  int seen_cycle[$];
  bit seen_por_tm[$];
  bit seen_windows_ok[$];
  bit seen_bira[$];
  mask_t seen_retests[$];
  mask_t completed[$];
  int seq_starts = 0;
  int seq_aborts_seen = 0;
  int err_budget_count = 0;
  int err_release_count = 0;
  int err_wdog_count = 0;
  int err_wdog_cycle = 0;
  int err_wdog_progress = 0;
  int por_bad = 0;
  int transparent_bad = 0;
  bit abort_hits_session = 1'b0;
  int abort_cycle = 0;
  int done_rise_cycle = 0;
  bit done_prev = 1'b0;
  int reset_bad = 0;
  bit reset_held = 1'b0;
  bit rst_n_prev = 1'b0;
  int clr_count = 0;
  int req_outside = 0;
  int req_over_gnt = 0;
  int start_gap_bad = 0;
  int start_gap_max = 0;
  int all_window_cycle = 0;
  int first_req_cycle = -1;
  int first_req_max = 0;
  int start_seen_cycle = 0;
  bit req_wait = 1'b0;
  int last_progress_cycle = 0;
  int abort_level_bad = 0;
  bit all_window_prev = 1'b0;
  mask_t req_prev = '0;
  mask_t gnt_prev = '0;
  int fuse_loads = 0;
  int fuse_load_cycle = 0;
  int fuse_done_cycle = 0;
  int chain_starts = 0;
  int chain_start_cycle = 0;
  int chain_done_cycle = 0;
  int alloc_starts = 0;
  int alloc_bad = 0;
  int chain_bad = 0;
  int req_hold_bad = 0;
  int req_drop_bad = 0;
  int bira_clr_count = 0;
  int bira_clr_bad = 0;
  int err_unrep_count = 0;
  int repair_busy_bad = 0;
  int defer_bad = 0;
  int defer_passes = 0;
  mask_t analysed_session = '0;
  bit defer_prev = 1'b0;
  int first_seq_cycle = 0;
  int chain_first_cycle = -1;
  int chain_first_done = -1;
  int seq_first_cycle = -1;
  mask_t cur_session = '0;
  mask_t last_pass_act = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Behavioral owners: grant after a random delay, release on request
  int gnt_wait[NM];
  int release_wait[NM];
  mask_t released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_gnt  <= hold_gnt;
      released <= '0;
      for (int index = 0; index < NM; index++) begin
        gnt_wait[index] <= 0;
        release_wait[index] <= 0;
      end
    end else begin
      for (int index = 0; index < NM; index++) begin
        if (hold_gnt[index]) begin
          own_gnt[index] <= 1'b1;
        end else if (!sched_req[index]) begin
          own_gnt[index] <= 1'b0;
          released[index] <= 1'b0;
          gnt_wait[index] <= $urandom_range(gnt_delay_max, 0);
          release_wait[index] <= release_after;
        end else if (!own_gnt[index] && !released[index] && !never_gnt[index]) begin
          if (gnt_wait[index] == 0) own_gnt[index] <= 1'b1;
          else gnt_wait[index] <= gnt_wait[index] - 1;
        end else if (own_gnt[index] && lane_window[index] && release_mem[index]) begin
          if (release_wait[index] == 0) begin
            own_gnt[index]  <= 1'b0;
            released[index] <= 1'b1;
          end else begin
            release_wait[index] <= release_wait[index] - 1;
          end
        end
      end
    end
  end

  // Behavioral lane windows: set after the grant is seen with the request, clear with it
  mask_t window_flag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_flag <= '0;
    else window_flag <= sched_req & (window_flag | own_gnt);
  end

  assign lane_window = window_flag & sched_req;

  // Behavioral sequencer and lanes. Sessions of one run are disjoint, so a pass whose lanes
  // lie in the current session is a retest.
  int seq_left;
  int seq_stall;
  bit seq_abort_seen;
  bit seq_prog_err;
  bit seq_retest;
  mask_t seq_act;
  int pass_no[NM];
  int bira_busy_left[NM];
  wire is_retest = (sched_lane_act & cur_session) != '0;
  wire [NM-1:0] session_allowed = is_retest ? cur_session : sched_lane_act;

  function automatic mask_t pass_fails(input mask_t act);
    mask_t fails = '0;
    for (int index = 0; index < NM; index++) begin
      if (act[index] && fail_inject[index] && pass_no[index] <= fail_passes[index])
        fails[index] = 1'b1;
    end
    return fails;
  endfunction

  function automatic mask_t pair_fails(input mask_t act);
    mask_t fails = '0;
    for (int index = 0; index < NM; index++) begin
      if (act[index] && fail_inject[index] && pass_no[index] <= pair_passes[index])
        fails[index] = 1'b1;
    end
    return fails;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy <= 1'b0;
      seq_done_p <= 1'b0;
      seq_aborted <= 1'b0;
      seq_err_prog_p <= 1'b0;
      seq_progress <= 1'b0;
      lane_fail <= '0;
      lane_bira_fail <= '0;
      lane_bira_defer <= '0;
      seq_left <= 0;
      seq_stall <= 0;
      seq_abort_seen <= 1'b0;
      seq_prog_err <= 1'b0;
      seq_retest <= 1'b0;
      seq_act <= '0;
      cur_session <= '0;
      for (int index = 0; index < NM; index++) pass_no[index] <= 0;
    end else begin
      seq_done_p <= 1'b0;
      seq_err_prog_p <= 1'b0;
      if (sched_clr_p) begin
        lane_fail <= '0;
        cur_session <= '0;
        for (int index = 0; index < NM; index++) pass_no[index] <= 0;
      end
      if (sched_bira_clr_p) begin
        lane_bira_fail  <= '0;
        lane_bira_defer <= '0;
      end
      if (sched_seq_start_p) begin
        seq_busy <= 1'b1;
        seq_aborted <= 1'b0;
        seq_abort_seen <= 1'b0;
        seq_act <= sched_lane_act;
        seq_retest <= is_retest;
        seq_left <= $urandom_range(seq_len_max, seq_len_min);
        seq_stall <= (stall_session == seq_starts) ? stall_cycles : 0;
        seq_prog_err <= (prog_err_session == seq_starts);
        seq_progress <= 1'b0;
        seq_starts <= seq_starts + 1;
        last_pass_act <= sched_lane_act;
        for (int index = 0; index < NM; index++) begin
          if (sched_lane_act[index]) pass_no[index] <= pass_no[index] + 1;
        end
        if (is_retest) begin
          seen_retests.push_back(sched_lane_act);
        end else begin
          cur_session <= sched_lane_act;
          seen_act.push_back(sched_lane_act);
          seen_group.push_back(int'(sched_group));
          seen_alg.push_back(int'(sched_seq_alg));
          seen_cycle.push_back(cycle);
          seen_por_tm.push_back(sched_por_tm);
          seen_windows_ok.push_back((sched_lane_act & ~lane_window) == '0);
          seen_bira.push_back(sched_bira_en);
        end
      end else if (seq_busy) begin
        if (sched_seq_abort && !seq_abort_seen) begin
          seq_abort_seen <= 1'b1;
          seq_aborts_seen <= seq_aborts_seen + 1;
          seq_stall <= 0;
          if (seq_left > 3) seq_left <= 3;
          seq_progress <= 1'b1;
        end else if (seq_stall != 0) begin
          seq_stall <= seq_stall - 1;
          seq_progress <= 1'b0;
        end else if (seq_left != 0) begin
          seq_left <= seq_left - 1;
          seq_progress <= 1'b1;
        end else begin
          seq_done_p <= 1'b1;
          seq_busy <= 1'b0;
          seq_progress <= 1'b0;
          seq_aborted <= seq_abort_seen;
          seq_err_prog_p <= seq_prog_err && !seq_abort_seen;
          lane_fail <= lane_fail | pass_fails(seq_act) | pair_fails(seq_act);
          if (sched_bira_en) begin
            lane_bira_fail <= pass_fails(seq_act) | (sched_bira_defer ? '0 : pair_fails(seq_act));
            lane_bira_defer <= sched_bira_defer ? pair_fails(seq_act) : '0;
          end
          if (!seq_abort_seen && !seq_prog_err && !seq_retest) completed.push_back(seq_act);
        end
      end
    end
  end

  // Lanes stay busy with their analysis for a few cycles after a failing pass
  always @(posedge clk or negedge rst_n) begin
    mask_t done_fails;
    if (!rst_n) begin
      lane_bira_busy <= '0;
      for (int index = 0; index < NM; index++) bira_busy_left[index] <= 0;
    end else begin
      done_fails = pass_fails(seq_act);
      for (int index = 0; index < NM; index++) begin
        if (seq_busy && seq_left == 0 && seq_stall == 0 && !sched_seq_start_p && sched_bira_en &&
            done_fails[index]) begin
          bira_busy_left[index] <= $urandom_range(bira_busy_max, 0);
          lane_bira_busy[index] <= 1'b1;
        end else if (bira_busy_left[index] != 0) begin
          bira_busy_left[index] <= bira_busy_left[index] - 1;
        end else begin
          lane_bira_busy[index] <= 1'b0;
        end
      end
    end
  end

  // Behavioral fuse controller: the load takes a random time
  int fuse_wait;
  bit fuse_loading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_loaded <= 1'b0;
      fuse_load_done_p <= 1'b0;
      fuse_loading <= 1'b0;
      fuse_wait <= 0;
    end else begin
      fuse_load_done_p <= 1'b0;
      if (sched_fuse_load_p) begin
        fuse_loading <= 1'b1;
        fuse_wait <= $urandom_range(load_len_max, 1);
        fuse_loads <= fuse_loads + 1;
        fuse_load_cycle <= cycle;
      end else if (fuse_loading) begin
        if (fuse_wait == 0) begin
          fuse_loading <= 1'b0;
          fuse_load_done_p <= 1'b1;
          fuse_loaded <= 1'b1;
          fuse_done_cycle <= cycle;
        end else begin
          fuse_wait <= fuse_wait - 1;
        end
      end
    end
  end

  // Behavioral repair chain, with an optional readback mismatch near its end
  int chain_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rchain_busy <= 1'b0;
      rchain_done_p <= 1'b0;
      rchain_err_p <= 1'b0;
      chain_wait <= 0;
    end else begin
      rchain_done_p <= 1'b0;
      rchain_err_p  <= 1'b0;
      if (sched_chain_start_p) begin
        if (rchain_busy || fuse_loading) chain_bad <= chain_bad + 1;
        rchain_busy <= 1'b1;
        chain_wait <= $urandom_range(chain_len_max, 2);
        chain_starts <= chain_starts + 1;
        chain_start_cycle <= cycle;
      end else if (rchain_busy) begin
        if (chain_wait == 1 && chain_err_inject) rchain_err_p <= 1'b1;
        if (chain_wait == 0) begin
          rchain_busy <= 1'b0;
          rchain_done_p <= 1'b1;
          chain_done_cycle <= cycle;
        end else begin
          chain_wait <= chain_wait - 1;
        end
      end
    end
  end

  // Behavioral spare allocator. Each new entry takes one free spare, and a failing memory
  // without a free spare is unrepairable. The outputs carry noise until done.
  int alloc_wait;
  int spares_left[NM];
  mask_t alloc_pending_new;
  mask_t alloc_pending_unrep;

  always @(posedge clk or negedge rst_n) begin
    mask_t new_entries;
    mask_t unrepairable;
    if (!rst_n) begin
      alloc_busy <= 1'b0;
      alloc_done_p <= 1'b0;
      alloc_new <= '0;
      alloc_unrep <= '0;
      alloc_wait <= 0;
      alloc_pending_new <= '0;
      alloc_pending_unrep <= '0;
      for (int index = 0; index < NM; index++) spares_left[index] <= spares_start[index];
    end else begin
      alloc_done_p <= 1'b0;
      if (sched_clr_p) begin
        for (int index = 0; index < NM; index++) spares_left[index] <= spares_start[index];
      end
      if (sched_alloc_start_p) begin
        new_entries  = '0;
        unrepairable = '0;
        for (int index = 0; index < NM; index++) begin
          if (sched_alloc_mask[index] && lane_bira_fail[index]) begin
            if (unrep_at[index] == pass_no[index] || spares_left[index] == 0) begin
              unrepairable[index] = 1'b1;
            end else begin
              new_entries[index] = 1'b1;
              spares_left[index] <= spares_left[index] - 1;
            end
          end
        end
        if (sched_alloc_mask != last_pass_act || seq_busy || lane_bira_busy != '0 || alloc_busy)
          alloc_bad <= alloc_bad + 1;
        alloc_pending_new <= new_entries;
        alloc_pending_unrep <= unrepairable;
        alloc_new <= mask_t'({$urandom, $urandom});
        alloc_unrep <= mask_t'({$urandom, $urandom});
        alloc_busy <= 1'b1;
        alloc_wait <= $urandom_range(alloc_len_max, 1);
        alloc_starts <= alloc_starts + 1;
      end else if (alloc_busy) begin
        if (alloc_wait == 0) begin
          alloc_busy <= 1'b0;
          alloc_done_p <= 1'b1;
          alloc_new <= alloc_pending_new;
          alloc_unrep <= alloc_pending_unrep;
        end else begin
          alloc_wait <= alloc_wait - 1;
        end
      end
    end
  end

  // Monitor
  always @(posedge clk) begin
    bit all_window;
    all_window = (sched_lane_act != '0) && ((lane_window & sched_lane_act) == sched_lane_act);
    if (all_window && !all_window_prev) all_window_cycle <= cycle;
    all_window_prev <= all_window;
    if (sched_seq_start_p && !sched_por_tm && !is_retest) begin
      if (cycle - all_window_cycle > 2) start_gap_bad <= start_gap_bad + 1;
      if (cycle - all_window_cycle > start_gap_max) start_gap_max <= cycle - all_window_cycle;
    end
    if (rst_n) begin
      if ((sched_req & ~session_allowed) != '0) req_outside <= req_outside + 1;
      if ((sched_req & ~req_prev & gnt_prev) != '0) req_over_gnt <= req_over_gnt + 1;
      if (sched_seq_abort && !seq_busy && !seq_done_p) abort_level_bad <= abort_level_bad + 1;
      if (sched_seq_start_p && sched_seq_transparent) transparent_bad <= transparent_bad + 1;
      if (rst_n_prev && !sched_ready && (!sched_por_tm || sched_req != '0 ||
                                         sched_owner != HB_OWN_POR))
        por_bad <= por_bad + 1;
    end else if (rst_n === 1'b0) begin
      // From the second reset cycle on, because a reset held from time zero has no edge and
      // reaches the flops only at the first clock edge in simulation
      if (reset_held && (sched_por_tm || sched_req != '0 || sched_ready || sched_busy))
        reset_bad <= reset_bad + 1;
    end
    if (acc_cmd_start_p) begin
      start_seen_cycle <= cycle;
      req_wait <= 1'b1;
    end else if (req_wait && sched_req != '0) begin
      first_req_cycle <= cycle;
      req_wait <= 1'b0;
    end
    if (seq_progress) last_progress_cycle <= cycle;
    if (sched_err_set[HB_ERR_BUDGET]) err_budget_count <= err_budget_count + 1;
    if (sched_err_set[HB_ERR_RELEASE]) err_release_count <= err_release_count + 1;
    if (sched_err_set[HB_ERR_WDOG]) begin
      err_wdog_count <= err_wdog_count + 1;
      err_wdog_cycle <= cycle;
      err_wdog_progress <= last_progress_cycle;
    end
    if (sched_clr_p) clr_count <= clr_count + 1;
    // Pair-read fails are deferred in exactly the first analysed pass of a session with
    // repair, and the request holds through the pass
    if (rst_n !== 1'b1 || sched_clr_p) begin
      analysed_session <= '0;
    end else if (sched_seq_start_p && sched_spare_pass == 2'd0) begin
      bit repair_on;
      bit first_pass;
      repair_on = (sched_owner == HB_OWN_POR) ? por_repair_en : acc_run_repair_en;
      first_pass = (sched_lane_act & analysed_session) == '0;
      analysed_session <= sched_session;
      if (sched_bira_defer != (sched_bira_en && repair_on && first_pass))
        defer_bad <= defer_bad + 1;
      if (sched_bira_defer) defer_passes <= defer_passes + 1;
    end
    if (seq_busy && !sched_seq_start_p && sched_bira_defer != defer_prev)
      defer_bad <= defer_bad + 1;
    defer_prev <= sched_bira_defer;
    if (sched_bira_clr_p) bira_clr_count <= bira_clr_count + 1;
    if (sched_bira_clr_p != sched_seq_start_p) bira_clr_bad <= bira_clr_bad + 1;
    if (sched_err_set[HB_ERR_UNREP]) err_unrep_count <= err_unrep_count + 1;
    if (sched_seq_start_p && !is_retest) first_seq_cycle <= cycle;
    if (!rst_n) begin
      chain_first_cycle <= -1;
      chain_first_done <= -1;
      seq_first_cycle <= -1;
    end else begin
      if (sched_chain_start_p && chain_first_cycle < 0) chain_first_cycle <= cycle;
      if (rchain_done_p && chain_first_done < 0) chain_first_done <= cycle;
      if (sched_seq_start_p && seq_first_cycle < 0) seq_first_cycle <= cycle;
    end
    // A test image goes out before the session's first pass, so only table broadcasts count
    if (sched_owner == HB_OWN_MFG && sched_bira_en &&
        (sched_alloc_start_p || (sched_chain_start_p && sched_image == 2'd0) ||
         (sched_seq_start_p && is_retest)) && sched_req != cur_session)
      req_hold_bad <= req_hold_bad + 1;
    if (req_prev != '0 && sched_req == '0 && sched_bira_en && (alloc_busy || rchain_busy))
      req_drop_bad <= req_drop_bad + 1;
    if (rst_n === 1'b1 && sched_repair_busy != (fuse_loading || rchain_busy || sched_fuse_load_p ||
                              sched_chain_start_p || fuse_load_done_p || rchain_done_p))
      repair_busy_bad <= repair_busy_bad + 1;
    if (acc_cmd_abort_p) begin
      abort_cycle <= cycle;
      abort_hits_session <= seq_busy && (seq_left > 2 || seq_stall > 0);
    end
    if (sched_done && !done_prev) done_rise_cycle <= cycle;
    done_prev  <= sched_done;
    req_prev   <= sched_req;
    gnt_prev   <= own_gnt;
    rst_n_prev <= rst_n;
    reset_held <= (rst_n === 1'b0);
  end

  // Independent session plan
  mask_t plan[$];
  int plan_group[$];
  mask_t plan_skip;

  task automatic make_plan(input mask_t mem_en, input logic [NG-1:0] group_en, input int budget,
                           input bit single);
    plan.delete();
    plan_group.delete();
    plan_skip = '0;
    for (int group = 0; group < NG; group++) begin
      mask_t session = '0;
      int sum = 0;
      if (!group_en[group]) continue;
      for (int index = 0; index < NM; index++) begin
        if (group_of(index) != group || !mem_en[index]) continue;
        if (weight_of(index) > budget) begin
          plan_skip[index] = 1'b1;
          continue;
        end
        if (session != '0 && (single || sum + weight_of(index) > budget)) begin
          plan.push_back(session);
          plan_group.push_back(group);
          session = '0;
          sum = 0;
        end
        session[index] = 1'b1;
        sum += weight_of(index);
      end
      if (session != '0) begin
        plan.push_back(session);
        plan_group.push_back(group);
      end
    end
  endtask

  // Spare test monitor: the image of every broadcast and the settings of every pass, in
  // order, and requests or ready over a test image
  int spare_images[$];
  int spare_kinds[$];
  mask_t spare_acts[$];
  bit spare_quiet[$];
  bit spare_image_live;
  bit spare_ready_prev;
  int spare_req_bad = 0;
  int spare_ready_bad = 0;
  int spare_clr_count = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      spare_image_live <= 1'b0;
      spare_ready_prev <= 1'b0;
    end else begin
      if (sched_chain_start_p) begin
        spare_images.push_back(int'(sched_image));
        spare_image_live <= sched_image != 2'd0;
      end
      if (sched_seq_start_p) begin
        spare_kinds.push_back(int'(sched_spare_pass));
        spare_acts.push_back(sched_lane_act);
        spare_quiet.push_back(!sched_log_en && !sched_bira_en);
      end
      if ((req_prev & ~sched_req) != '0 && (spare_image_live || rchain_busy))
        spare_req_bad <= spare_req_bad + 1;
      if (sched_ready && !spare_ready_prev && (spare_image_live || rchain_busy))
        spare_ready_bad <= spare_ready_bad + 1;
      if (sched_spare_clr_p) spare_clr_count <= spare_clr_count + 1;
      spare_ready_prev <= sched_ready;
    end
  end

  // Independent repair plan: passes, broadcasts, retests and results of every session, from
  // the sessions of the plan and the knobs of the behavioral lanes and allocator
  mask_t exp_fail;
  mask_t exp_unrep;
  mask_t exp_repaired;
  int exp_passes;
  int exp_allocs;
  int exp_chains;
  int exp_unrep_pulses;
  mask_t exp_retests[$];

  task automatic predict_repair(input bit bira, input bit repair);
    int spares[NM];
    mask_t deferred_mem;
    mask_t entry_mem;
    exp_fail = '0;
    exp_unrep = '0;
    exp_repaired = '0;
    exp_passes = 0;
    exp_allocs = 0;
    exp_chains = 0;
    exp_unrep_pulses = 0;
    exp_retests.delete();
    for (int index = 0; index < NM; index++) spares[index] = spares_start[index];
    foreach (plan[session]) begin
      mask_t act = plan[session];
      int pass = 1;
      deferred_mem = '0;
      entry_mem = '0;
      forever begin
        mask_t fails = '0;
        mask_t pairs = '0;
        mask_t deferred;
        mask_t new_entries = '0;
        mask_t unrepairable = '0;
        mask_t retest;
        exp_passes++;
        for (int index = 0; index < NM; index++) begin
          if (act[index] && fail_inject[index] && pass <= fail_passes[index]) fails[index] = 1'b1;
          if (act[index] && fail_inject[index] && pass <= pair_passes[index]) pairs[index] = 1'b1;
        end
        exp_fail |= fails | pairs;
        if (!bira) break;
        deferred = (repair && pass == 1) ? pairs : '0;
        fails |= pairs & ~deferred;
        deferred_mem |= deferred;
        if ((fails | deferred) != '0) exp_allocs++;
        for (int index = 0; index < NM; index++) begin
          if (!fails[index]) continue;
          if (unrep_at[index] == pass || spares[index] == 0) begin
            unrepairable[index] = 1'b1;
          end else begin
            new_entries[index] = 1'b1;
            spares[index]--;
          end
          if (repair && pass == PASS_LIMIT + int'(deferred_mem[index])) unrepairable[index] = 1'b1;
        end
        if (unrepairable != '0) exp_unrep_pulses++;
        exp_unrep |= unrepairable;
        exp_repaired |= act & ~fails & entry_mem;
        entry_mem |= new_entries;
        if (new_entries != '0) exp_chains++;
        retest = (new_entries | deferred) & ~unrepairable;
        if (retest == '0 || !repair) break;
        exp_retests.push_back(retest);
        act = retest;
        pass++;
      end
    end
  endtask

  function automatic mask_t union_of_plan(input int count);
    mask_t all = '0;
    for (int index = 0; index < count && index < plan.size(); index++) all |= plan[index];
    return all;
  endfunction

  // Stimulus helpers
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_for_done(output bit timed_out);
    int waited = 0;
    timed_out = 1'b0;
    while (!sched_done) begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        timed_out = 1'b1;
        return;
      end
    end
  endtask

  task automatic do_reset(input bit strap, input bit repair_strap);
    rst_n <= 1'b0;
    por_en <= strap;
    por_repair_en <= repair_strap;
    idle(3);
    check(!sched_por_tm && !sched_ready && sched_req == '0 && !sched_busy,
          "outputs idle during reset");
    rst_n <= 1'b1;
  endtask

  int run_seen_base;
  int run_completed_base;
  int run_budget_base;
  int run_release_base;
  int run_wdog_base;
  int run_clr_base;
  int run_seq_base;
  int run_alloc_base;
  int run_chain_base;
  int run_retest_base;
  int run_unrep_base;
  int run_bira_clr_base;

  task automatic mark_counts();
    run_seq_base = seq_starts;
    run_alloc_base = alloc_starts;
    run_chain_base = chain_starts;
    run_retest_base = seen_retests.size();
    run_unrep_base = err_unrep_count;
    run_bira_clr_base = bira_clr_count;
  endtask

  // Passes, allocations, broadcasts and repair results of the last run against the plan
  task automatic check_repair(input int extra_chains, input string name);
    bit retests_match = (seen_retests.size() - run_retest_base) == exp_retests.size();
    for (int index = 0; retests_match && index < exp_retests.size(); index++) begin
      if (seen_retests[run_retest_base+index] != exp_retests[index]) retests_match = 1'b0;
    end
    check(seq_starts - run_seq_base == exp_passes, $sformatf(
          "%s: %0d passes, %0d expected", name, seq_starts - run_seq_base, exp_passes));
    check(bira_clr_count - run_bira_clr_base == exp_passes, {name, ": analysis cleared per pass"});
    check(alloc_starts - run_alloc_base == (sched_bira_en ? exp_allocs : 0), {
          name, ": one allocation per pass with a fail"});
    check(chain_starts - run_chain_base == exp_chains + extra_chains, $sformatf(
          "%s: %0d broadcasts, %0d expected", name, chain_starts - run_chain_base,
          exp_chains + extra_chains));
    check(retests_match, {name, ": retests on the memories with new entries"});
    check(sched_mem_unrep == exp_unrep, {name, ": MEM_UNREP"});
    check(sched_mem_repaired == exp_repaired, {name, ": MEM_REPAIRED"});
    check(err_unrep_count - run_unrep_base == exp_unrep_pulses, {name, ": ERR.UNREP"});
  endtask

  task automatic pulse_start();
    mark_counts();
    run_seen_base = seen_act.size();
    run_completed_base = completed.size();
    run_budget_base = err_budget_count;
    run_release_base = err_release_count;
    run_wdog_base = err_wdog_count;
    run_clr_base = clr_count;
    @(posedge clk);
    acc_cmd_start_p <= 1'b1;
    @(posedge clk);
    acc_cmd_start_p <= 1'b0;
    @(posedge clk);
  endtask

  task automatic setup_run(input mask_t mem_en, input logic [NG-1:0] group_en, input int budget,
                           input bit single, input int wdog);
    acc_mem_en <= mem_en;
    acc_group_en <= group_en;
    acc_budget <= budget[15:0];
    acc_run_log_en <= single;
    acc_run_bira_en <= (bira_mode == 2) ? 1'($urandom_range(1, 0)) : bira_mode[0];
    acc_run_repair_en <= 1'($urandom_range(1, 0));
    acc_run_alg <= HB_ALG_MARCHC;
    acc_run_ustart <= HB_RUN_USTART_W'($urandom_range(HB_PROG_DEPTH - 1, 0));
    acc_wdog <= wdog;
    make_plan(mem_en, group_en, budget, single);
    @(posedge clk);
  endtask

  // Clean run: sessions, skips, results and throughput against the plan
  task automatic clean_run(input mask_t mem_en, input logic [NG-1:0] group_en, input int budget,
                           input bit single, input string name);
    bit timed_out;
    bit sessions_match;
    mask_t tested;
    bit expect_pass;
    setup_run(mem_en, group_en, budget, single, 0);
    pulse_start();
    check(sched_busy && sched_owner == HB_OWN_MFG && !sched_done, {name, ": busy after start"});
    check(
        sched_log_en == single && sched_seq_alg == HB_ALG_MARCHC &&
          sched_seq_ustart == acc_run_ustart && sched_bira_en == acc_run_bira_en,
        {name, ": run settings"});
    wait_for_done(timed_out);
    check(!timed_out, {name, ": run ends"});
    if (timed_out) return;

    sessions_match = (seen_act.size() - run_seen_base) == plan.size();
    for (int index = 0; sessions_match && index < plan.size(); index++) begin
      if (seen_act[run_seen_base+index] != plan[index] ||
          seen_group[run_seen_base+index] != plan_group[index] ||
          seen_alg[run_seen_base+index] != int'(HB_ALG_MARCHC) ||
          !seen_windows_ok[run_seen_base+index])
        sessions_match = 1'b0;
    end
    if (!sessions_match) begin
      $display("%s: %0d sessions seen, %0d planned", name, seen_act.size() - run_seen_base,
               plan.size());
      for (int index = 0; index < plan.size(); index++) $display("  plan %h", plan[index]);
      for (int index = run_seen_base; index < seen_act.size(); index++)
      $display("  seen %h", seen_act[index]);
    end
    check(sessions_match, {name, ": sessions match the plan"});

    tested = union_of_plan(plan.size());
    predict_repair(sched_bira_en, acc_run_repair_en);
    expect_pass = plan_skip == '0 && (exp_fail & ~exp_repaired) == '0 && exp_unrep == '0 &&
        !chain_err_inject;
    check_repair(0, name);
    check(sched_mem_done == tested, {name, ": MEM_DONE"});
    check(sched_mem_skip == plan_skip, {name, ": MEM_SKIP"});
    check(err_budget_count - run_budget_base == (plan_skip != '0 ? 1 : 0), {name, ": ERR.BUDGET"});
    check(err_release_count == run_release_base && err_wdog_count == run_wdog_base, {
          name, ": no release or watchdog error"});
    check(clr_count - run_clr_base == 1, {name, ": one clear pulse"});
    check(sched_pass == expect_pass && !sched_aborted && !sched_busy, {name, ": result"});
    check(sched_req == '0, {name, ": requests dropped"});
    if (plan.size() != 0 && hold_gnt == '0) begin
      if (first_req_cycle - start_seen_cycle > first_req_max)
        first_req_max = first_req_cycle - start_seen_cycle;
      check(first_req_cycle >= start_seen_cycle && first_req_cycle - start_seen_cycle <= 6,
            $sformatf(
            "%s: first request %0d cycles after start", name, first_req_cycle - start_seen_cycle));
    end
    @(posedge clk);
    check(sched_owner == HB_OWN_NONE && sched_done, {name, ": engine free after the run"});
  endtask

  // Abort, early release and watchdog runs end aborted with the finished sessions done
  task automatic check_stopped_run(input string name);
    mask_t done_sessions = '0;
    int seen = seen_act.size() - run_seen_base;
    bit prefix = 1'b1;
    for (int index = run_completed_base; index < completed.size(); index++)
      done_sessions |= completed[index];
    for (int index = 0; index < seen; index++) begin
      if (index >= plan.size() || seen_act[run_seen_base+index] != plan[index]) prefix = 1'b0;
    end
    check(prefix, {name, ": sessions so far follow the plan"});
    check(sched_done && sched_aborted && !sched_pass && !sched_busy, {name, ": aborted result"});
    check(sched_mem_done == done_sessions, {name, ": MEM_DONE holds only finished sessions"});
    check(sched_req == '0 && !sched_seq_abort, {name, ": requests and abort dropped"});
  endtask

  task automatic abort_run(input int offset, input string name);
    bit timed_out;
    int seq_aborts_base;
    setup_run('1, '1, $urandom_range(12, 4), 1'b0, 0);
    seq_aborts_base = seq_aborts_seen;
    pulse_start();
    idle(offset);
    acc_cmd_abort_p <= 1'b1;
    @(posedge clk);
    acc_cmd_abort_p <= 1'b0;
    @(posedge clk);
    wait_for_done(timed_out);
    check(!timed_out, {name, ": run ends"});
    if (timed_out) return;
    if (sched_aborted) begin
      check_stopped_run(name);
      if (abort_hits_session)
        check(seq_aborts_seen - seq_aborts_base == 1 && done_rise_cycle - abort_cycle <= 12, {
              name, ": running session stopped through the sequencer"});
    end else begin
      check(abort_cycle >= done_rise_cycle - 2, {name, ": abort missed only at the end of the run"
            });
      check(sched_mem_done == union_of_plan(plan.size()) && sched_mem_skip == plan_skip, {
            name, ": late abort leaves a complete run"});
    end
    check(
        seq_aborts_seen - seq_aborts_base <= 1 &&
          seen_act.size() - run_seen_base ==
          completed.size() - run_completed_base + seq_aborts_seen - seq_aborts_base,
        {name, ": every started session finished or was aborted"});
    check(err_release_count == run_release_base && err_wdog_count == run_wdog_base, {
          name, ": no other error"});
  endtask

  // Power-on, strap set: fuse load and broadcast, then every group in one session, in order,
  // without requests. A repair strap of 2 is random.
  task automatic por_run(input mask_t fails, input int repair_strap, input string name);
    int waited = 0;
    bit match;
    int group_count = 0;
    int por_bad_base;
    int load_base = fuse_loads;
    bit repair = (repair_strap == 2) ? 1'($urandom_range(1, 0)) : repair_strap[0];
    bit expect_ready_pass;
    fail_inject = fails;
    do_reset(1'b1, repair);
    mark_counts();
    make_plan('1, '1, 65535, 1'b0);
    por_bad_base  = por_bad;
    run_seen_base = seen_act.size();
    run_clr_base  = clr_count;
    @(posedge clk);
    while (!sched_ready && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
      acc_cmd_start_p <= waited == 3;
    end
    check(sched_ready, {name, ": ready rises"});
    check(por_bad == por_bad_base, {name, ": test mode held by the power-on owner until ready"});
    check(!sched_por_tm && sched_por_ran && sched_owner == HB_OWN_NONE, {name, ": after ready"});
    match = 1'b1;
    for (int group = 0; group < NG; group++) begin
      if (members_of(group) == '0) continue;
      if (run_seen_base + group_count >= seen_act.size() ||
          seen_act[run_seen_base+group_count] != members_of(
              group
          ) || seen_alg[run_seen_base+group_count] != int'(HB_ALG_MARCHCM) ||
              !seen_por_tm[run_seen_base+group_count] ||
              seen_bira[run_seen_base+group_count] != repair)
        match = 1'b0;
      group_count++;
    end
    check(match && seen_act.size() - run_seen_base == group_count, {
          name, ": one March C- session per group"});
    check(fuse_loads - load_base == 1 && fuse_load_cycle <= fuse_done_cycle &&
          chain_starts - run_chain_base >= 1 && chain_first_cycle > fuse_done_cycle &&
          seq_first_cycle > chain_first_done, {
          name, ": fuses loaded and broadcast before the first session"});
    predict_repair(repair, repair);
    check_repair(1, name);
    expect_ready_pass = (exp_fail & ~exp_repaired) == '0 && exp_unrep == '0 && !chain_err_inject;
    check(sched_ready_pass == expect_ready_pass, {name, ": ready_pass"});
    check(clr_count == run_clr_base, {name, ": start during power-on refused"});
    idle(4);
    check(sched_ready && !sched_busy && !sched_done, {name, ": ready holds"});
    fail_inject = '0;
  endtask

  task automatic reset_knobs();
    for (int index = 0; index < NM; index++) begin
      fail_passes[index]  = NEVER;
      pair_passes[index]  = 0;
      unrep_at[index]     = 0;
      spares_start[index] = SPARES;
    end
    fail_inject = '0;
    chain_err_inject = 1'b0;
    load_len_max = 20;
    chain_len_max = 30;
    alloc_len_max = 12;
    bira_busy_max = 5;
    bira_mode = 2;
  endtask

  // Expected broadcasts and passes of a clean run with analysis on the plan's sessions
  task automatic spare_expect(input mask_t rows, input mask_t cols, output int images[$],
                              output int kinds[$], output mask_t acts[$], output int tests);
    tests = 0;
    images.delete();
    kinds.delete();
    acts.delete();
    foreach (plan[session]) begin
      mask_t with_rows = plan[session] & rows;
      mask_t with_cols = plan[session] & cols;
      if (with_rows != '0) begin
        images.push_back(1);
        kinds.push_back(1);
        acts.push_back(with_rows);
      end
      if (with_cols != '0) begin
        images.push_back(2);
        kinds.push_back(2);
        acts.push_back(with_cols);
      end
      if (with_rows != '0 || with_cols != '0) begin
        images.push_back(0);
        tests++;
      end
      kinds.push_back(0);
      acts.push_back(plan[session]);
    end
  endtask

  task automatic spare_test_run(input mask_t rows, input mask_t cols, input string name);
    bit timed_out;
    int images[$];
    int kinds[$];
    mask_t acts[$];
    int image_base;
    int kind_base;
    int req_bad_base;
    int clr_base;
    int tests;
    bit match;
    reset_knobs();
    bira_mode = 1;
    lane_free_row = rows;
    lane_free_col = cols;
    setup_run('1, '1, 65535, 1'b0, 0);
    acc_run_repair_en <= 1'b1;
    spare_expect(rows, cols, images, kinds, acts, tests);
    image_base = spare_images.size();
    kind_base = spare_kinds.size();
    req_bad_base = spare_req_bad;
    clr_base = spare_clr_count;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out && sched_pass && !sched_aborted, {name, ": run ends and passes"});
    check(sched_mem_done == union_of_plan(plan.size()), {name, ": every session done"});
    match = (spare_images.size() - image_base) == images.size() &&
        (spare_kinds.size() - kind_base) == kinds.size();
    for (int index = 0; match && index < images.size(); index++)
      match = spare_images[image_base+index] == images[index];
    for (int index = 0; match && index < kinds.size(); index++)
      match = spare_kinds[kind_base+index] == kinds[index] &&
          spare_acts[kind_base+index] == acts[index] &&
          spare_quiet[kind_base+index] == (kinds[index] != 0);
    check(match, $sformatf("%s: broadcasts %p and passes %p in order", name, images, kinds));
    check(spare_req_bad == req_bad_base, {name, ": requests fall only with the table back"});
    check(spare_clr_count - clr_base == tests, {name, ": records cleared once per spare test"});
  endtask

  task automatic spare_abort_run(input string name);
    bit timed_out;
    int image_base;
    int waited = 0;
    reset_knobs();
    bira_mode = 1;
    lane_free_row = '1;
    lane_free_col = '0;
    setup_run('1, '1, 65535, 1'b0, 0);
    image_base = spare_images.size();
    pulse_start();
    while (!(sched_spare_pass == 2'd1 && seq_busy) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(sched_spare_pass == 2'd1 && seq_busy, {name, ": spare-test pass under way"});
    acc_cmd_abort_p <= 1'b1;
    @(posedge clk);
    acc_cmd_abort_p <= 1'b0;
    wait_for_done(timed_out);
    check(!timed_out && sched_aborted && !sched_pass, {name, ": run ends aborted"});
    check(spare_images.size() - image_base == 2 && spare_images[$] == 0,
          {name, ": the image, then the table, and no further broadcast"});
    check(sched_mem_done == '0, {name, ": the session is not done"});
    check(spare_req_bad == 0, {name, ": requests fall only with the table back"});
  endtask

  task automatic spare_por_run(input string name);
    int waited = 0;
    int image_base = spare_images.size();
    reset_knobs();
    lane_free_row = '1;
    lane_free_col = (SPARES > HB_SPARE_ROWS) ? '1 : '0;
    do_reset(1'b1, 1'b1);
    while (!sched_ready && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(sched_ready && sched_ready_pass, {name, ": ready rises with ready_pass"});
    check(spare_images.size() - image_base == 1 + NG * ((SPARES > HB_SPARE_ROWS) ? 3 : 2),
          {name, ": the fuse broadcast and the spare test of every group"});
    check(spare_images[$] == 0, {name, ": the last broadcast before ready is the table"});
    check(spare_ready_bad == 0, {name, ": ready rises only with the table in the memories"});
  endtask

  // Random repair scripts on a few memories
  task automatic random_repair_knobs();
    reset_knobs();
    for (int index = 0; index < NM; index++) begin
      if ($urandom_range(3, 0) != 0) continue;
      fail_inject[index]  = 1'b1;
      fail_passes[index]  = $urandom_range(PASS_LIMIT + 1, 0);
      pair_passes[index]  = ($urandom_range(2, 0) == 0) ? $urandom_range(PASS_LIMIT + 2, 1) : 0;
      unrep_at[index]     = ($urandom_range(3, 0) == 0) ? $urandom_range(PASS_LIMIT + 1, 1) : 0;
      spares_start[index] = $urandom_range(SPARES, 0);
    end
  endtask

  // One memory of the first group with pair-read fails in its first pairs passes, in a run
  // with analysis, against the plan and against the hand-counted passes and broadcasts
  task automatic defer_run(input int pairs, input int cells, input int spares, input bit repair,
                           input int passes, input int chains, input bit repaired,
                           input bit unrepairable, input string name);
    bit timed_out;
    mask_t first = members_of(0);
    mask_t mem = first & ~(first - 1);
    int defer_base = defer_passes;
    reset_knobs();
    bira_mode = 1;
    fail_inject = mem;
    pair_passes[$clog2(mem)] = pairs;
    fail_passes[$clog2(mem)] = cells;
    spares_start[$clog2(mem)] = spares;
    setup_run(mem, '1, 65535, 1'b0, 0);
    acc_run_repair_en <= repair;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out, {name, ": run ends"});
    predict_repair(1'b1, repair);
    check_repair(0, name);
    check(seq_starts - run_seq_base == passes && chain_starts - run_chain_base == chains, $sformatf(
          "%s: %0d passes and %0d broadcasts, %0d and %0d expected", name,
          seq_starts - run_seq_base, chain_starts - run_chain_base, passes, chains));
    check(sched_mem_repaired == (repaired ? mem : '0) &&
          sched_mem_unrep == (unrepairable ? mem : '0), {name, ": repaired and unrepairable"});
    check(defer_passes - defer_base == (repair ? 1 : 0), {name, ": passes with deferral"});
    check(sched_mem_done == mem && sched_pass == repaired, {name, ": result"});
    reset_knobs();
  endtask

  task automatic pulse_apply();
    @(posedge clk);
    acc_cmd_repair_apply_p <= 1'b1;
    @(posedge clk);
    acc_cmd_repair_apply_p <= 1'b0;
  endtask

  // Abort or early release while the first session is in its allocation or its broadcast
  task automatic abort_in_analysis(input bit in_chain, input bit by_release, input string name);
    bit timed_out;
    int waited = 0;
    mask_t first = members_of(0);
    reset_knobs();
    bira_mode = 1;
    fail_inject = first & ~(first - 1);
    fail_passes[$clog2(fail_inject)] = 1;
    alloc_len_max = 120;
    chain_len_max = 120;
    setup_run('1, '1, 65535, 1'b0, 0);
    acc_run_repair_en <= 1'b1;
    pulse_start();
    while (!(in_chain ? rchain_busy : alloc_busy) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (by_release) begin
      release_after = 0;
      release_mem   = fail_inject;
    end else begin
      acc_cmd_abort_p <= 1'b1;
      @(posedge clk);
      acc_cmd_abort_p <= 1'b0;
    end
    wait_for_done(timed_out);
    release_mem = '0;
    check(!timed_out, {name, ": run ends"});
    check(sched_done && sched_aborted && !sched_pass && !sched_busy, {name, ": aborted result"});
    check((err_release_count - run_release_base >= 1) == by_release, {name, ": ERR.RELEASE"});
    check(alloc_starts - run_alloc_base == 1 && chain_starts - run_chain_base == 1 &&
          seq_starts - run_seq_base == 1, {name, ": allocation and broadcast finish, no retest"});
    check(chain_done_cycle > chain_start_cycle, {name, ": broadcast completed"});
    check(sched_mem_done == '0 && sched_mem_repaired == '0, {
          name, ": interrupted session not done"});
    check(sched_req == '0 && req_drop_bad == 0, {name, ": requests dropped after the broadcast"});
    reset_knobs();
  endtask

  // Main sequence
  initial begin
    bit timed_out;
    int waited;
    mask_t mem_en;
    logic [NG-1:0] group_en;
    int budget;
    int weight_sum;
    int weight_max;
    mask_t members;
    int first;

    lane_free_row = '0;
    lane_free_col = '0;
    acc_cmd_start_p = 1'b0;
    acc_cmd_abort_p = 1'b0;
    acc_run_alg = HB_ALG_MARCHCM;
    acc_run_ustart = '0;
    acc_run_log_en = 1'b0;
    acc_run_bira_en = 1'b0;
    acc_run_repair_en = 1'b0;
    acc_cmd_repair_apply_p = 1'b0;
    reset_knobs();
    acc_group_en = '1;
    acc_mem_en = '1;
    acc_budget = 16'hFFFF;
    acc_wdog = 32'h0001_0000;
    safe_claim = 1'b0;
    safe_lane_act = '0;
    weight_sum = 0;
    weight_max = 0;
    for (int index = 0; index < NM; index++) begin
      weight_sum += weight_of(index);
      if (weight_of(index) > weight_max) weight_max = weight_of(index);
    end

    // Power-on with the strap clear
    do_reset(1'b0, 1'b0);
    waited = 0;
    while (!sched_ready && waited < 40) begin
      @(posedge clk);
      waited++;
    end
    check(sched_ready && waited <= 16, $sformatf("no power-on test: ready after %0d cycles", waited
          ));
    check(sched_ready_pass && !sched_por_ran && seen_act.size() == 0,
          "no power-on test: pass, not ran, no session");

    // Power-on with the strap set, clean and with one failing memory
    por_run('0, 2, "power-on");
    por_run(mask_t'(1) << $urandom_range(NM - 1, 0), 2, "power-on with a fail");

    // Power-on watchdog
    acc_wdog <= 50;
    stall_session = seq_starts;
    stall_cycles  = 200;
    run_wdog_base = err_wdog_count;
    do_reset(1'b1, 1'b0);
    waited = 0;
    while (!sched_ready && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(sched_ready && !sched_ready_pass && err_wdog_count - run_wdog_base == 1,
          "power-on watchdog: ready with fail");
    stall_session = -1;
    acc_wdog <= 32'h0001_0000;
    por_run('0, 2, "power-on again");

    // Abort while idle does nothing
    acc_cmd_abort_p <= 1'b1;
    @(posedge clk);
    acc_cmd_abort_p <= 1'b0;
    idle(3);
    check(!sched_busy && !sched_done && !sched_aborted && sched_owner == HB_OWN_NONE,
          "abort while idle");

    // Full budget, single budget, log mode
    clean_run('1, '1, 65535, 1'b0, "all memories, unlimited budget");
    clean_run('1, '1, 1, 1'b0, "budget 1");
    clean_run('1, '1, 65535, 1'b1, "log mode");
    clean_run('1, '1, 0, 1'b0, "budget 0");
    clean_run('0, '1, 8, 1'b0, "no memory enabled");

    // Random packing
    for (int trial = 0; trial < 60; trial++) begin
      case ($urandom_range(
          3, 0
      ))
        0: mem_en = '1;
        1: mem_en = mask_t'({$urandom, $urandom});
        2: mem_en = mask_t'({$urandom, $urandom}) | mask_t'({$urandom, $urandom});
        default: mem_en = mask_t'({$urandom, $urandom}) & mask_t'({$urandom, $urandom});
      endcase
      group_en = ($urandom_range(2, 0) == 0) ? '1 : NG'($urandom);
      case ($urandom_range(
          4, 0
      ))
        0: budget = $urandom_range(3, 0);
        1: budget = $urandom_range(10, 1);
        2: budget = $urandom_range(weight_sum, 1);
        3: budget = $urandom_range(65535, 0);
        default: budget = 65535;
      endcase
      gnt_delay_max = $urandom_range(12, 0);
      seq_len_min   = $urandom_range(8, 1);
      seq_len_max   = seq_len_min + $urandom_range(60, 0);
      fail_inject   = ($urandom_range(2, 0) == 0) ? (mask_t'(1) << $urandom_range(NM - 1, 0)) : '0;
      clean_run(mem_en, group_en, budget, $urandom_range(4, 0) == 0, $sformatf(
                "random run %0d", trial));
    end
    fail_inject   = '0;
    gnt_delay_max = 4;
    seq_len_min   = 5;
    seq_len_max   = 40;
    check(start_gap_bad == 0, $sformatf(
          "session start at most 2 cycles after the last window (%0d)", start_gap_max));
    check(req_outside == 0, "requests only inside the session");
    check(req_over_gnt == 0, "no request rises over a high grant");

    // A grant still high holds its request back
    hold_gnt = mask_t'(1);
    idle(2);
    setup_run('1, '1, 65535, 1'b0, 0);
    pulse_start();
    idle(12);
    check(sched_req[0] == 1'b0 && sched_busy, "request held while grant is high");
    hold_gnt = '0;
    wait_for_done(timed_out);
    check(!timed_out && sched_pass && sched_mem_done == union_of_plan(plan.size()),
          "run completes after the grant drops");
    check(req_over_gnt == 0, "no request rose over the held grant");

    // Abort at several points of a run
    bira_mode = 0;
    abort_run(0, "abort at once");
    abort_run(3, "abort while packing");
    gnt_delay_max = 30;
    abort_run(8, "abort while waiting for grants");
    gnt_delay_max = 4;
    for (int trial = 0; trial < 12; trial++) begin
      seq_len_min = 20;
      seq_len_max = 80;
      abort_run($urandom_range(200, 10), $sformatf("abort random %0d", trial));
    end
    seq_len_min = 5;
    seq_len_max = 40;
    clean_run('1, '1, 6, 1'b0, "run after aborts");
    check(abort_level_bad == 0, "abort level only while the sequencer runs");

    // Early release in the first session, before and after the sequencer starts
    for (int trial = 0; trial < 4; trial++) begin
      setup_run(members_of(0), '1, 65535, 1'b0, 0);
      release_mem = (mask_t'(1) << $urandom_range(NM - 1, 0)) & members_of(0);
      if (release_mem == '0) release_mem = members_of(0) & ~(members_of(0) - 1);
      release_after = trial * 6;
      seq_len_min   = 40;
      seq_len_max   = 60;
      pulse_start();
      wait_for_done(timed_out);
      check(!timed_out, "early release: run ends");
      check_stopped_run($sformatf("early release %0d", trial));
      check(err_release_count - run_release_base >= 1, "early release: ERR.RELEASE");
      release_mem = '0;
      idle(4);
    end
    seq_len_min = 5;
    seq_len_max = 40;

    // Watchdog on a memory that never grants
    never_gnt   = mask_t'(1) << $urandom_range(NM - 1, 0);
    setup_run('1, '1, 65535, 1'b0, 40);
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out, "watchdog on grant: run ends");
    check_stopped_run("watchdog on grant");
    check(err_wdog_count - run_wdog_base == 1, "watchdog on grant: one ERR.WDOG");
    waited = (err_wdog_progress > start_seen_cycle) ? err_wdog_progress : start_seen_cycle;
    check(err_wdog_cycle - waited >= 40 && err_wdog_cycle - waited <= 46, $sformatf(
          "watchdog on grant: fired %0d cycles after the last activity", err_wdog_cycle - waited));
    never_gnt = '0;

    // Watchdog on a sequencer that stalls
    setup_run('1, '1, 6, 1'b0, 50);
    stall_session = seq_starts + 1;
    stall_cycles  = 300;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out, "watchdog on stall: run ends");
    check_stopped_run("watchdog on stall");
    check(err_wdog_count - run_wdog_base == 1, "watchdog on stall: one ERR.WDOG");
    check(err_wdog_cycle - err_wdog_progress >= 50 && err_wdog_cycle - err_wdog_progress <= 56,
          $sformatf(
          "watchdog on stall: fired %0d cycles after the last progress",
          err_wdog_cycle - err_wdog_progress
          ));
    stall_session = -1;
    bira_mode = 2;

    // No watchdog when it is off, or when progress comes in time
    stall_session = seq_starts;
    stall_cycles  = 300;
    clean_run('1, '1, 65535, 1'b0, "long stall with the watchdog off");
    setup_run('1, '1, weight_max, 1'b0, 60);
    stall_session = seq_starts + 1;
    stall_cycles  = 40;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out && sched_pass && err_wdog_count == run_wdog_base,
          "short stall under the watchdog limit");
    stall_session = -1;

    // Program error in the second session
    setup_run('1, '1, 5, 1'b0, 0);
    prog_err_session = seq_starts + 1;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out && sched_done && !sched_pass && !sched_aborted,
          "program error: failed, not aborted");
    check(sched_mem_done == plan[0] && seen_act.size() - run_seen_base == 2,
          "program error: only the first session done, no further session");
    prog_err_session = -1;

    // Arbiter: in-field claim, refused start, tie won by the run
    safe_claim <= 1'b1;
    idle(3);
    check(sched_owner == HB_OWN_SAFE, "claim gives the engine to the in-field client");
    run_clr_base = clr_count;
    acc_cmd_start_p <= 1'b1;
    @(posedge clk);
    acc_cmd_start_p <= 1'b0;
    idle(8);
    check(!sched_busy && clr_count == run_clr_base && sched_owner == HB_OWN_SAFE && sched_req == '0,
          "start refused while the in-field client holds the engine");
    safe_claim <= 1'b0;
    idle(3);
    check(sched_owner == HB_OWN_NONE, "engine free after the claim drops");
    setup_run('1, '1, 65535, 1'b0, 0);
    run_clr_base = clr_count;
    @(posedge clk);
    acc_cmd_start_p <= 1'b1;
    safe_claim <= 1'b1;
    @(posedge clk);
    acc_cmd_start_p <= 1'b0;
    idle(2);
    check(sched_owner == HB_OWN_MFG && sched_busy, "tie: the run wins");
    wait_for_done(timed_out);
    check(!timed_out && sched_pass, "tie: run completes");
    idle(3);
    check(sched_owner == HB_OWN_SAFE, "tie: in-field client gets the engine after the run");
    safe_claim <= 1'b0;
    idle(3);

    // Reset in the middle of a run, then power-on again
    setup_run('1, '1, 4, 1'b0, 0);
    pulse_start();
    idle(60);
    por_run('0, 2, "power-on after a reset under traffic");
    clean_run('1, '1, 7, 1'b0, "run after the reset");

    // Runs with analysis and repair passes under random repair scripts
    for (int trial = 0; trial < 40; trial++) begin
      random_repair_knobs();
      bira_mode = 1;
      gnt_delay_max = $urandom_range(8, 0);
      alloc_len_max = $urandom_range(30, 1);
      chain_len_max = $urandom_range(60, 2);
      bira_busy_max = $urandom_range(8, 0);
      budget = ($urandom_range(1, 0) == 0) ? 65535 : $urandom_range(10, 1);
      clean_run(($urandom_range(2, 0) == 0) ? mask_t'({$urandom, $urandom}) : '1, '1, budget,
                $urandom_range(5, 0) == 0, $sformatf("repair run %0d", trial));
    end
    reset_knobs();
    gnt_delay_max = 4;

    // Deferred pair-read fails. Pair fails in pass 1 alone give a retest without a broadcast
    // and leave the memory neither repaired nor unrepairable. A short that fails pair reads
    // until a spare covers it is repaired in pass 2, also behind a cell fault of pass 1. Pair
    // fails that never stop make the memory unrepairable after pass R+C+2. Without REPAIR_EN
    // the single pass takes them.
    // A memory with a spare more than the build has reaches its last allowed pass with a
    // spare still free.
    defer_run(1, 0, SPARES, 1'b1, 2, 0, 1'b0, 1'b0, "deferred pair fails only in pass 1");
    defer_run(2, 0, SPARES, 1'b1, 3, 1, 1'b1, 1'b0, "pair fails until pass 2");
    defer_run(1, 1, SPARES, 1'b1, 2, 1, 1'b1, 1'b0, "cell fault and deferred pair fails");
    if (SPARES > 1) defer_run(2, 1, SPARES, 1'b1, 3, 2, 1'b1, 1'b0, "cell fault, then pair fails");
    else defer_run(2, 1, SPARES, 1'b1, 2, 1, 1'b0, 1'b1, "cell fault, then pair fails");
    defer_run(PASS_LIMIT, 0, SPARES, 1'b1, PASS_LIMIT + 1, PASS_LIMIT - 1, 1'b1, 1'b0,
              "pair fails until pass R+C+1");
    defer_run(NEVER, 0, SPARES, 1'b1, PASS_LIMIT + 1, PASS_LIMIT - 1, 1'b0, 1'b1,
              "pair fails in every pass");
    defer_run(NEVER, 0, SPARES + 1, 1'b1, PASS_LIMIT + 1, PASS_LIMIT, 1'b0, 1'b1,
              "pair fails in every pass, a spare left at pass R+C+2");
    defer_run(0, NEVER, SPARES + 1, 1'b1, PASS_LIMIT, PASS_LIMIT, 1'b0, 1'b1,
              "cell fails in every pass, a spare left at pass R+C+1");
    defer_run(NEVER, NEVER, SPARES, 1'b1, PASS_LIMIT, PASS_LIMIT - 1, 1'b0, 1'b1,
              "cell and pair fails in every pass");
    defer_run(NEVER, 0, SPARES, 1'b0, 1, 1, 1'b0, 1'b0, "pair fails without REPAIR_EN");

    // A repair chain mismatch fails the run
    bira_mode = 1;
    fail_inject = mask_t'(1);
    fail_passes[0] = 1;
    chain_err_inject = 1'b1;
    clean_run('1, '1, 65535, 1'b0, "run with a chain mismatch");
    reset_knobs();

    // Allocation and broadcast are activity for the watchdog
    bira_mode = 1;
    fail_inject = mask_t'(1);
    fail_passes[0] = 1;
    alloc_len_max = 150;
    chain_len_max = 150;
    run_wdog_base = err_wdog_count;
    setup_run('1, '1, 65535, 1'b0, 40);
    acc_run_repair_en <= 1'b1;
    pulse_start();
    wait_for_done(timed_out);
    check(!timed_out && err_wdog_count == run_wdog_base && !sched_aborted,
          "watchdog: no expiry during long allocations and broadcasts");
    predict_repair(1'b1, 1'b1);
    check_repair(0, "watchdog with repair");
    check(sched_pass && sched_mem_repaired == mask_t'(1), "watchdog with repair: memory repaired");
    reset_knobs();

    // Abort during the allocation and during the broadcast
    abort_in_analysis(1'b0, 1'b0, "abort in the allocation");
    abort_in_analysis(1'b1, 1'b0, "abort in the broadcast");
    abort_in_analysis(1'b0, 1'b1, "early release in the allocation");
    abort_in_analysis(1'b1, 1'b1, "early release in the broadcast");
    clean_run('1, '1, 9, 1'b0, "run after aborts in the analysis");

    // Power-on with repair: repairable, unrepairable and a chain mismatch
    reset_knobs();
    for (int group = 0; group < NG; group++) begin
      members = members_of(group);
      first = $clog2(members & ~(members - 1));
      fail_inject[first] = 1'b1;
      fail_passes[first] = $urandom_range(SPARES, 1);
    end
    mem_en = fail_inject;
    por_run(mem_en, 1, "power-on repair");
    check(sched_ready_pass && sched_mem_repaired == mem_en, "power-on repair: all repaired");
    reset_knobs();
    mem_en = mask_t'(1) << $urandom_range(NM - 1, 0);
    por_run(mem_en, 1, "power-on unrepairable");
    check(!sched_ready_pass && sched_mem_unrep == mem_en, "power-on unrepairable: MEM_UNREP");
    reset_knobs();
    chain_err_inject = 1'b1;
    por_run('0, 2, "power-on with a chain mismatch");
    reset_knobs();
    random_repair_knobs();
    por_run(fail_inject, 1, "power-on with random repair scripts");
    reset_knobs();

    // Repair apply: load and broadcast when not loaded, then broadcast only
    do_reset(1'b0, 1'b0);
    idle(20);
    mark_counts();
    waited = fuse_loads;
    pulse_apply();
    @(posedge clk);
    check(sched_repair_busy && sched_owner == HB_OWN_NONE && !sched_busy,
          "repair apply: busy without the engine");
    acc_cmd_start_p <= 1'b1;
    run_clr_base = clr_count;
    @(posedge clk);
    acc_cmd_start_p <= 1'b0;
    while (sched_repair_busy) @(posedge clk);
    check(fuse_loads - waited == 1 && chain_starts - run_chain_base == 1 &&
          chain_start_cycle > fuse_done_cycle && seq_starts == run_seq_base &&
          clr_count == run_clr_base && !sched_busy,
          "repair apply: one load, then one broadcast, and the start was ignored");
    mark_counts();
    pulse_apply();
    idle(2);
    while (sched_repair_busy) @(posedge clk);
    check(fuse_loads - waited == 1 && chain_starts - run_chain_base == 1,
          "second repair apply: broadcast only");
    clean_run('1, '1, 65535, 1'b0, "run after repair apply");

    // Spare test: the images, the table and pass 1 in order, quiet spare-test passes, an abort
    // in a spare-test pass, and a power-on with free spares
    spare_test_run('1, (SPARES > HB_SPARE_ROWS) ? mask_t'({NM / 2{2'b01}}) : '0,
                   "spare test with free rows and some free columns");
    spare_test_run('0, (SPARES > HB_SPARE_ROWS) ? mask_t'('1) : '0,
                   "spare test with free columns only");
    spare_test_run('0, '0, "session without free spares");
    spare_abort_run("abort in a spare-test pass");
    spare_por_run("power-on with free spares");
    lane_free_row = '0;
    lane_free_col = '0;
    clean_run('1, '1, 65535, 1'b0, "run after the spare tests");

    check(chain_bad == 0, "no broadcast over another broadcast or a load");
    check(alloc_bad == 0, "allocation only on the pass's memories, lanes idle and settled");
    check(req_hold_bad == 0, "requests held through allocation, broadcast and retest");
    check(req_drop_bad == 0, "requests drop only after the allocation and broadcast");
    check(bira_clr_bad == 0, "analysis cleared with every pass start");
    check(repair_busy_bad == 0, "repair busy covers every load and broadcast of the scheduler");
    check(defer_bad == 0, "pair-read fails deferred in exactly the first analysed pass with repair");
    check(reset_bad == 0, "outputs idle in every reset cycle");
    check(transparent_bad == 0, "no transparent session outside the in-field client");
    $display(
        "throughput: first request at most %0d cycles after start, session start at most %0d cycles after the last window",
        first_req_max, start_gap_max);
    $display("tb_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sched failed");
    $finish;
  end

endmodule

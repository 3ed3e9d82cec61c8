// Run and session state machine of the scheduler. For each session we raise the requests and
// start the sequencer once every window is set. With analysis on, the session first tests its
// free spares under two test images and puts the table back, and after pass 1 we run the
// allocator, the broadcast and the retests before the requests drop. Aborts, early releases
// and the watchdog all end the run through the same drain and report steps, after the table
// is back in the memories.
module hb_sched_run (
    clk,
    rst_n,
    por_en,
    por_repair_en,
    acc_cmd_start_p,
    acc_run_alg,
    acc_run_ustart,
    acc_run_log_en,
    acc_run_bira_en,
    acc_run_repair_en,
    acc_cmd_repair_apply_p,
    safe_claim,
    safe_lane_act,
    acc_cmd_pend,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    own_gnt,
    fuse_load_done_p,
    fuse_loaded,
    rchain_done_p,
    rchain_err_p,
    alloc_done_p,
    alloc_new,
    alloc_unrep,
    lane_bira_fail,
    lane_bira_defer,
    lane_free_row,
    lane_free_col,
    skip_mask,
    abort_now,
    release_abort,
    wdog_abort,
    pack_valid,
    pack_found,
    pack_session,
    pack_group,
    window_all_q,
    fail_any_q,
    bira_busy_any_q,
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
    sched_safe_grant_p,
    sched_image,
    sched_session,
    sched_spare_pass,
    sched_spare_clr_p,
    start_ok,
    issue,
    run_mfg,
    run_active,
    run_strap,
    run_window,
    tally_decide,
    lane_act_q,
    run_abort_q,
    skip_check_q,
    tally_any_unrep_q
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam [3:0] ST_STRAP = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_PACK = 4'd2;
  localparam [3:0] ST_WINDOW = 4'd3;
  localparam [3:0] ST_RUN = 4'd4;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_REPORT = 4'd6;
  localparam [3:0] ST_LOAD = 4'd7;
  localparam [3:0] ST_CHAIN = 4'd8;
  localparam [3:0] ST_SETTLE = 4'd9;
  localparam [3:0] ST_ALLOC = 4'd10;
  localparam [3:0] ST_TALLY = 4'd11;
  localparam [2:0] CHAIN_POR = 3'd0;
  localparam [2:0] CHAIN_APPLY = 3'd1;
  localparam [2:0] CHAIN_SESSION = 3'd2;
  localparam [2:0] CHAIN_IMAGE = 3'd3;
  localparam [2:0] CHAIN_TABLE = 3'd4;
  localparam [1:0] IMAGE_TABLE = 2'd0;
  localparam [1:0] IMAGE_ROWS = 2'd1;
  localparam [1:0] IMAGE_COLS = 2'd2;
  localparam [1:0] SETTLE_LAST = 2'd3;
  localparam [HB_NMEM-1:0] MEM_NONE = {HB_NMEM{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire por_en;
  input wire por_repair_en;
  input wire acc_cmd_start_p;
  input wire [HB_RUN_ALG_W-1:0] acc_run_alg;
  input wire [HB_RUN_USTART_W-1:0] acc_run_ustart;
  input wire acc_run_log_en;
  input wire acc_run_bira_en;
  input wire acc_run_repair_en;
  input wire acc_cmd_repair_apply_p;
  input wire safe_claim;
  input wire [HB_NMEM-1:0] safe_lane_act;
  input wire acc_cmd_pend;
  input wire seq_busy;
  input wire seq_done_p;
  input wire seq_aborted;
  input wire seq_err_prog_p;
  input wire [HB_NMEM-1:0] own_gnt;
  input wire fuse_load_done_p;
  input wire fuse_loaded;
  input wire rchain_done_p;
  input wire rchain_err_p;
  input wire alloc_done_p;
  input wire [HB_NMEM-1:0] alloc_new;
  input wire [HB_NMEM-1:0] alloc_unrep;
  input wire [HB_NMEM-1:0] lane_bira_fail;
  input wire [HB_NMEM-1:0] lane_bira_defer;
  input wire [HB_NMEM-1:0] lane_free_row;
  input wire [HB_NMEM-1:0] lane_free_col;
  input wire [HB_NMEM-1:0] skip_mask;
  input wire abort_now;
  input wire release_abort;
  input wire wdog_abort;
  input wire pack_valid;
  input wire pack_found;
  input wire [HB_NMEM-1:0] pack_session;
  input wire [1:0] pack_group;
  input wire window_all_q;
  input wire fail_any_q;
  input wire bira_busy_any_q;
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
  output wire sched_safe_grant_p;
  output wire [1:0] sched_image;
  output wire [HB_NMEM-1:0] sched_session;
  output wire [1:0] sched_spare_pass;
  output wire sched_spare_clr_p;
  output wire start_ok;
  output wire issue;
  output wire run_mfg;
  output wire run_active;
  output wire run_strap;
  output wire run_window;
  output wire tally_decide;
  output reg [HB_NMEM-1:0] lane_act_q;
  output reg run_abort_q;
  output reg skip_check_q;
  output wire tally_any_unrep_q;

  reg [3:0] state_q;
  reg [1:0] owner_q;
  reg ready_q;
  reg ready_pass_q;
  reg por_ran_q;
  reg por_tm_q;
  reg busy_q;
  reg done_q;
  reg pass_q;
  reg aborted_q;
  reg [HB_RUN_ALG_W-1:0] run_alg_q;
  reg [HB_PROG_AW-1:0] run_ustart_q;
  reg run_log_q;
  reg run_bira_q;
  reg run_repair_q;
  reg run_err_q;
  reg [HB_NMEM-1:0] req_q;
  reg [HB_NMEM-1:0] mem_done_q;
  reg [HB_NMEM-1:0] mem_skip_q;
  reg [1:0] group_q;
  reg seq_start_q;
  reg seq_abort_q;
  reg clr_q;

  // Repair sequencing state
  reg [2:0] chain_ctx_q;
  reg fuse_load_q;
  reg chain_start_q;
  reg alloc_start_q;
  reg [HB_NMEM-1:0] alloc_mask_q;
  reg [HB_NMEM-1:0] session_q;
  reg [1:0] settle_q;
  reg tally_phase_q;
  wire pass_first;
  wire [HB_NMEM-1:0] tally_retest_q;
  wire tally_any_new_q;
  wire tally_any_retest_q;

  // Spare test state
  reg [1:0] image_q;
  reg [1:0] spare_pass_q;
  reg spare_clr_q;
  reg spare_quit_q;
  reg [HB_NMEM-1:0] spare_rows_q;
  reg [HB_NMEM-1:0] spare_cols_q;

  wire run_por;
  wire run_safe;
  wire claim_ok;
  wire analyzing;
  wire stopping;
  wire session_end;
  wire session_clean;
  wire session_go;
  wire pass_fail_any;
  wire clean_end;
  wire settled;
  wire retest_go;
  wire retest_start;
  wire pass_over;
  wire bira_end;
  wire [HB_NMEM-1:0] begin_session;
  wire [HB_NMEM-1:0] begin_rows;
  wire [HB_NMEM-1:0] begin_cols;

  // Engine arbiter
  assign start_ok = acc_cmd_start_p & ready_q & (owner_q == HB_OWN_NONE) & (state_q == ST_IDLE);
  // A command still on its way from the register file holds the claim off, so a run
  // accepted in the same cycle as a claim always wins.
  assign claim_ok = safe_claim & ready_q & (owner_q == HB_OWN_NONE) & (state_q == ST_IDLE) &
      ~acc_cmd_start_p & ~acc_cmd_repair_apply_p & ~acc_cmd_pend;
  assign run_safe = owner_q == HB_OWN_SAFE;
  assign run_mfg = owner_q == HB_OWN_MFG;
  assign run_por = owner_q == HB_OWN_POR;
  assign analyzing = (state_q == ST_SETTLE) | (state_q == ST_ALLOC) | (state_q == ST_TALLY) | ((state_q == ST_CHAIN) & ((chain_ctx_q == CHAIN_SESSION) |
      (chain_ctx_q == CHAIN_IMAGE) | (chain_ctx_q == CHAIN_TABLE)));
  assign run_active = (state_q == ST_PACK) | (state_q == ST_WINDOW) | (state_q == ST_RUN) |
      analyzing;

  assign stopping = abort_now | run_abort_q;

  // Session start, with the spare test first when analysis is on and a free spare exists
  assign begin_session = (state_q == ST_PACK) ? pack_session : session_q;
  assign begin_rows = begin_session & lane_free_row;
  assign begin_cols = begin_session & lane_free_col;

  // Session end and issue
  assign session_end = (state_q == ST_RUN) & (seq_done_p | seq_err_prog_p);
  assign session_clean = ~seq_aborted & ~seq_err_prog_p;
  assign issue = (state_q == ST_PACK) & pack_valid & pack_found & ~seq_busy & ~abort_now &
      ~run_abort_q;
  assign session_go = (issue & run_por) | ((state_q == ST_WINDOW) & ~abort_now & window_all_q);

  // Analysis passes. We end a pass whose lanes saw no fail at once, as without analysis. The
  // sequencer ends a pass two cycles after it saw every lane idle with no compare in flight,
  // and a lane's fail flag rises the cycle after the failing compare, so the flags are final
  // here. A lane without a fail has an empty queue and cleared state, so the allocator would
  // find nothing and the tally would only mark the retested memories repaired. A deferred
  // pair-read fail counts here, because its memory is retested.
  assign pass_fail_any = |(lane_act_q & (lane_bira_fail | lane_bira_defer));
  assign clean_end = session_end & run_bira_q & session_clean & (spare_pass_q == 2'd0) &
      ~pass_fail_any;
  assign settled = (state_q == ST_SETTLE) & (settle_q == SETTLE_LAST) & ~bira_busy_any_q;
  assign tally_decide = (state_q == ST_TALLY) & tally_phase_q;
  assign retest_go = run_repair_q & ~run_abort_q & ~abort_now & tally_any_retest_q;
  // A pass with deferred fails but no new entry goes to its retest without a broadcast
  assign pass_over = (tally_decide & ~tally_any_new_q) |
      ((state_q == ST_CHAIN) & (chain_ctx_q == CHAIN_SESSION) & rchain_done_p);
  assign retest_start = pass_over & retest_go;
  assign bira_end = pass_over & ~retest_go;

  // State decodes for the parent
  assign run_strap = state_q == ST_STRAP;
  assign run_window = state_q == ST_WINDOW;

  // Run control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_STRAP;
      owner_q <= HB_OWN_POR;
      ready_q <= 1'b0;
      ready_pass_q <= 1'b0;
      por_ran_q <= 1'b0;
      por_tm_q <= 1'b0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      aborted_q <= 1'b0;
      run_alg_q <= HB_ALG_MARCHCM;
      run_ustart_q <= {HB_PROG_AW{1'b0}};
      run_log_q <= 1'b0;
      run_bira_q <= 1'b0;
      run_repair_q <= 1'b0;
      run_err_q <= 1'b0;
      run_abort_q <= 1'b0;
      skip_check_q <= 1'b0;
      lane_act_q <= MEM_NONE;
      req_q <= MEM_NONE;
      mem_done_q <= MEM_NONE;
      mem_skip_q <= MEM_NONE;
      group_q <= 2'd0;
      seq_start_q <= 1'b0;
      seq_abort_q <= 1'b0;
      clr_q <= 1'b0;
      chain_ctx_q <= CHAIN_POR;
      fuse_load_q <= 1'b0;
      chain_start_q <= 1'b0;
      alloc_start_q <= 1'b0;
      alloc_mask_q <= MEM_NONE;
      session_q <= MEM_NONE;
      settle_q <= 2'd0;
      tally_phase_q <= 1'b0;
      image_q <= IMAGE_TABLE;
      spare_pass_q <= 2'd0;
      spare_clr_q <= 1'b0;
      spare_quit_q <= 1'b0;
      spare_rows_q <= MEM_NONE;
      spare_cols_q <= MEM_NONE;
    end else begin
      seq_start_q <= 1'b0;
      spare_clr_q <= 1'b0;
      clr_q <= 1'b0;
      skip_check_q <= 1'b0;
      fuse_load_q <= 1'b0;
      chain_start_q <= 1'b0;
      alloc_start_q <= 1'b0;

      if (skip_check_q & (|mem_skip_q)) run_err_q <= 1'b1;
      if (rchain_err_p & (run_por | run_mfg)) run_err_q <= 1'b1;
      if (abort_now) begin
        run_abort_q <= 1'b1;
        if (release_abort | wdog_abort) run_err_q <= 1'b1;
      end

      case (state_q)
        // The power-on sequence loads and broadcasts the fuses before its first session
        ST_STRAP: begin
          por_tm_q <= 1'b1;
          por_ran_q <= por_en;
          busy_q <= 1'b1;
          run_bira_q <= por_en & por_repair_en;
          run_repair_q <= por_en & por_repair_en;
          chain_ctx_q <= CHAIN_POR;
          fuse_load_q <= por_en;
          state_q <= por_en ? ST_LOAD : ST_DRAIN;
        end

        ST_IDLE: begin
          if (start_ok) begin
            owner_q <= HB_OWN_MFG;
            busy_q <= 1'b1;
            done_q <= 1'b0;
            pass_q <= 1'b0;
            aborted_q <= 1'b0;
            clr_q <= 1'b1;
            mem_done_q <= MEM_NONE;
            mem_skip_q <= skip_mask;
            skip_check_q <= 1'b1;
            run_alg_q <= acc_run_alg;
            run_ustart_q <= acc_run_ustart;
            run_log_q <= acc_run_log_en;
            run_bira_q <= acc_run_bira_en;
            run_repair_q <= acc_run_repair_en;
            run_err_q <= 1'b0;
            run_abort_q <= 1'b0;
            state_q <= ST_PACK;
          end else if (acc_cmd_repair_apply_p) begin
            // The register file accepts the command only while the engine is free
            chain_ctx_q <= CHAIN_APPLY;
            fuse_load_q <= ~fuse_loaded;
            chain_start_q <= fuse_loaded;
            state_q <= fuse_loaded ? ST_CHAIN : ST_LOAD;
          end else if (claim_ok) begin
            // A run command in the same cycle has already won the engine above
            owner_q <= HB_OWN_SAFE;
          end else if ((owner_q == HB_OWN_SAFE) & ~safe_claim) begin
            owner_q <= HB_OWN_NONE;
          end
        end

        ST_PACK: begin
          if (abort_now | run_abort_q | (pack_valid & ~pack_found)) begin
            state_q <= ST_DRAIN;
          end else if (issue) begin
            lane_act_q <= pack_session;
            session_q <= pack_session;
            group_q <= pack_group;
            if (!run_por) begin
              req_q   <= pack_session & ~own_gnt;
              state_q <= ST_WINDOW;
            end
          end
        end

        // A request rises only while the owner's grant is low
        ST_WINDOW: begin
          if (abort_now) begin
            req_q   <= MEM_NONE;
            state_q <= ST_DRAIN;
          end else begin
            req_q <= req_q | (lane_act_q & ~own_gnt);
          end
        end

        ST_RUN: begin
          if (session_end & (spare_pass_q != 2'd0)) begin
            // A stopped or failed spare test still puts the table back before the requests
            // fall
            spare_pass_q <= 2'd0;
            seq_abort_q <= 1'b0;
            chain_start_q <= 1'b1;
            chain_ctx_q <= CHAIN_TABLE;
            image_q <= IMAGE_TABLE;
            state_q <= ST_CHAIN;
            if (seq_err_prog_p) run_err_q <= 1'b1;
            if (~session_clean) spare_quit_q <= 1'b1;
            if (~stopping & session_clean & (spare_pass_q == IMAGE_ROWS) & (|spare_cols_q)) begin
              chain_ctx_q <= CHAIN_IMAGE;
              image_q <= IMAGE_COLS;
            end
          end else if (clean_end) begin
            // Ends as the analysed pass would, with an abort of this cycle already counted
            req_q <= MEM_NONE;
            seq_abort_q <= 1'b0;
            if (~stopping) mem_done_q <= mem_done_q | session_q;
            state_q <= stopping ? ST_DRAIN : ST_PACK;
          end else if (session_end & run_bira_q & session_clean) begin
            // A finished pass is always analyzed, even when an abort has just arrived
            seq_abort_q <= 1'b0;
            settle_q <= 2'd0;
            state_q <= ST_SETTLE;
          end else if (session_end) begin
            req_q <= MEM_NONE;
            seq_abort_q <= 1'b0;
            if (session_clean) mem_done_q <= mem_done_q | lane_act_q;
            if (seq_err_prog_p) run_err_q <= 1'b1;
            if (seq_aborted) run_abort_q <= 1'b1;
            if (abort_now | run_abort_q | ~session_clean) state_q <= ST_DRAIN;
            else state_q <= ST_PACK;
          end else if (abort_now) begin
            seq_abort_q <= 1'b1;
          end
        end

        // Lets the lanes' analysis settle before the allocator reads it
        ST_SETTLE: begin
          if (settle_q != SETTLE_LAST) settle_q <= settle_q + 2'd1;
          if (settled) begin
            alloc_start_q <= 1'b1;
            alloc_mask_q <= lane_act_q;
            state_q <= ST_ALLOC;
          end
        end

        ST_ALLOC: begin
          if (alloc_done_p) begin
            tally_phase_q <= 1'b0;
            state_q <= ST_TALLY;
          end
        end

        // Reduces the pass results in one cycle and decides in the next
        ST_TALLY: begin
          tally_phase_q <= 1'b1;
          if (tally_phase_q) begin
            if (tally_any_unrep_q) run_err_q <= 1'b1;
            if (tally_any_new_q) begin
              chain_ctx_q <= CHAIN_SESSION;
              chain_start_q <= 1'b1;
              state_q <= ST_CHAIN;
            end
          end
        end

        ST_LOAD: begin
          if (fuse_load_done_p) begin
            chain_start_q <= 1'b1;
            state_q <= ST_CHAIN;
          end
        end

        ST_CHAIN: begin
          if (rchain_done_p) begin
            case (chain_ctx_q)
              CHAIN_POR: state_q <= ST_PACK;
              CHAIN_APPLY: state_q <= ST_IDLE;
              CHAIN_IMAGE: begin
                if (stopping) begin
                  chain_ctx_q <= CHAIN_TABLE;
                  image_q <= IMAGE_TABLE;
                  chain_start_q <= 1'b1;
                end else begin
                  lane_act_q <= (image_q == IMAGE_ROWS) ? spare_rows_q : spare_cols_q;
                  spare_pass_q <= image_q;
                  seq_start_q <= 1'b1;
                  state_q <= ST_RUN;
                end
              end
              CHAIN_TABLE: begin
                if (stopping | spare_quit_q) begin
                  req_q   <= MEM_NONE;
                  state_q <= ST_DRAIN;
                end else begin
                  lane_act_q <= session_q;
                  seq_start_q <= 1'b1;
                  state_q <= ST_RUN;
                end
              end
              default: ;
            endcase
          end
        end

        // Lets the last fail flags reach the fail summary before the result is taken
        ST_DRAIN: begin
          state_q <= ST_REPORT;
        end

        ST_REPORT: begin
          busy_q <= 1'b0;
          owner_q <= HB_OWN_NONE;
          lane_act_q <= MEM_NONE;
          if (run_por) begin
            ready_q <= 1'b1;
            ready_pass_q <= ~por_ran_q | (~run_err_q & ~run_abort_q & ~fail_any_q);
            por_tm_q <= 1'b0;
          end else begin
            done_q <= 1'b1;
            pass_q <= ~run_err_q & ~run_abort_q & ~fail_any_q;
            aborted_q <= run_abort_q;
          end
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      // Start of a session. The spare test needs an image only for a kind with a free spare.
      if (session_go) begin
        spare_quit_q <= 1'b0;
        spare_rows_q <= begin_rows;
        spare_cols_q <= begin_cols;
        if (run_bira_q & (|(begin_rows | begin_cols))) begin
          spare_clr_q <= 1'b1;
          image_q <= (|begin_rows) ? IMAGE_ROWS : IMAGE_COLS;
          chain_ctx_q <= CHAIN_IMAGE;
          chain_start_q <= 1'b1;
          state_q <= ST_CHAIN;
        end else begin
          seq_start_q <= 1'b1;
          state_q <= ST_RUN;
        end
      end

      // Retest, and end of a session with analysis
      if (retest_start) begin
        lane_act_q <= tally_retest_q;
        seq_start_q <= 1'b1;
        state_q <= ST_RUN;
      end

      if (bira_end) begin
        req_q <= MEM_NONE;
        if (~run_abort_q) mem_done_q <= mem_done_q | session_q;
        state_q <= run_abort_q ? ST_DRAIN : ST_PACK;
      end
    end
  end

  assign sched_seq_start_p = seq_start_q;
  // The in-field client runs transparent March C- on its one memory with the log and the
  // analysis off
  assign sched_seq_alg = run_safe ? HB_ALG_TMARCHCM : run_alg_q;
  assign sched_seq_ustart = run_ustart_q;
  assign sched_seq_abort = seq_abort_q;
  assign sched_seq_transparent = run_safe;
  assign sched_log_en = run_log_q & ~run_safe & (spare_pass_q == 2'd0);
  assign sched_bira_en = run_bira_q & ~run_safe & (spare_pass_q == 2'd0);
  assign sched_bira_defer = sched_bira_en & run_repair_q & pass_first;
  assign sched_lane_act = run_safe ? safe_lane_act : lane_act_q;
  assign sched_por_tm = por_tm_q;
  assign sched_req = req_q;
  assign sched_clr_p = clr_q;
  assign sched_busy = busy_q;
  assign sched_done = done_q;
  assign sched_pass = pass_q;
  assign sched_aborted = aborted_q;
  assign sched_owner = owner_q;
  assign sched_group = group_q;
  assign sched_ready = ready_q;
  assign sched_ready_pass = ready_pass_q;
  assign sched_por_ran = por_ran_q;
  assign sched_mem_done = mem_done_q;
  assign sched_mem_skip = mem_skip_q;
  assign sched_fuse_load_p = fuse_load_q;
  assign sched_chain_start_p = chain_start_q;
  assign sched_alloc_start_p = alloc_start_q;
  assign sched_alloc_mask = alloc_mask_q;
  assign sched_bira_clr_p = seq_start_q;
  assign sched_repair_busy = (state_q == ST_LOAD) | (state_q == ST_CHAIN);
  assign sched_safe_grant_p = claim_ok;
  assign sched_image = image_q;
  assign sched_session = session_q;
  assign sched_spare_pass = spare_pass_q;
  assign sched_spare_clr_p = spare_clr_q;

  hb_sched_tally u_tally (
      .clk(clk),
      .rst_n(rst_n),
      .run_clear_p(start_ok),
      .session_clear_p(issue),
      .run_repair(run_repair_q),
      .retest_start_p(retest_start),
      .alloc_take_p((state_q == ST_ALLOC) & alloc_done_p),
      .tally_reduce_p((state_q == ST_TALLY) & ~tally_phase_q),
      .clean_end_p(clean_end),
      .lane_act(lane_act_q),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_defer(lane_bira_defer),
      .pass_first(pass_first),
      .tally_retest_q(tally_retest_q),
      .tally_any_new_q(tally_any_new_q),
      .tally_any_unrep_q(tally_any_unrep_q),
      .tally_any_retest_q(tally_any_retest_q),
      .mem_unrep_q(sched_mem_unrep),
      .mem_repaired_q(sched_mem_repaired)
  );

endmodule

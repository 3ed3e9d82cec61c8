// Scheduler invariants: one engine client, windows before a session, request and grant order,
// repair steps one at a time
module hb_sched_chk (
    clk,
    rst_n,
    seq_busy,
    lane_window,
    own_gnt,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    sched_por_tm,
    sched_req,
    sched_busy,
    sched_done,
    sched_owner,
    sched_ready,
    sched_session,
    sched_fuse_load_p,
    sched_chain_start_p,
    sched_alloc_start_p,
    sched_alloc_mask,
    sched_mem_unrep,
    sched_mem_repaired,
    alloc_busy,
    rchain_busy,
    acc_cmd_start_p,
    acc_cmd_abort_p,
    acc_wdog,
    safe_lane_act,
    seq_done_p,
    seq_err_prog_p,
    seq_progress,
    log_wait,
    lane_bira_busy,
    sched_err_set,
    sched_safe_grant_p,
    sched_image,
    sched_spare_pass
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_busy;
  input wire [HB_NMEM-1:0] lane_window;
  input wire [HB_NMEM-1:0] own_gnt;
  input wire sched_seq_start_p;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_abort;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire sched_por_tm;
  input wire [HB_NMEM-1:0] sched_req;
  input wire sched_busy;
  input wire sched_done;
  input wire [1:0] sched_owner;
  input wire sched_ready;
  input wire [HB_NMEM-1:0] sched_session;
  input wire sched_fuse_load_p;
  input wire sched_chain_start_p;
  input wire sched_alloc_start_p;
  input wire [HB_NMEM-1:0] sched_alloc_mask;
  input wire [HB_NMEM-1:0] sched_mem_unrep;
  input wire [HB_NMEM-1:0] sched_mem_repaired;
  input wire alloc_busy;
  input wire rchain_busy;
  input wire acc_cmd_start_p;
  input wire acc_cmd_abort_p;
  input wire [31:0] acc_wdog;
  input wire [HB_NMEM-1:0] safe_lane_act;
  input wire seq_done_p;
  input wire seq_err_prog_p;
  input wire seq_progress;
  input wire log_wait;
  input wire [HB_NMEM-1:0] lane_bira_busy;
  input wire [HB_ERR_W-1:0] sched_err_set;
  input wire sched_safe_grant_p;
  input wire [1:0] sched_image;
  input wire [1:0] sched_spare_pass;

  wire owner_runs = (sched_owner == HB_OWN_POR) || (sched_owner == HB_OWN_MFG);

  // Previous cycle
  logic rst_past;
  logic [1:0] owner_past;
  logic [HB_NMEM-1:0] req_past;
  logic [HB_NMEM-1:0] gnt_past;
  logic [HB_NMEM-1:0] lane_act_past;
  logic [HB_RUN_ALG_W-1:0] alg_past;
  logic [HB_PROG_AW-1:0] ustart_past;
  logic log_en_past;
  logic bira_en_past;
  logic ready_q;
  logic start_q;

  always @(posedge clk) begin
    rst_past <= rst_n;
    owner_past <= sched_owner;
    req_past <= sched_req;
    gnt_past <= own_gnt;
    lane_act_past <= sched_lane_act;
    alg_past <= sched_seq_alg;
    ustart_past <= sched_seq_ustart;
    log_en_past <= sched_log_en;
    bira_en_past <= sched_bira_en;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      ready_q <= sched_ready;
      start_q <= sched_seq_start_p;
    end
  end

  // Session of the sequencer, and idle cycles of a manufacturing run until an abort is asked
  // for. The count starts again when WDOG is written.
  logic running_q;
  logic bira_busy_q;
  logic stopped_q;
  logic [31:0] wdog_past;
  int idle_q;
  wire mfg = sched_busy && sched_owner == HB_OWN_MFG;
  wire activity = seq_progress || log_wait || lane_bira_busy != '0 || bira_busy_q || alloc_busy ||
      rchain_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      bira_busy_q <= 1'b0;
      stopped_q <= 1'b0;
      wdog_past <= '0;
      idle_q <= 0;
    end else begin
      if (sched_seq_start_p) running_q <= 1'b1;
      else if (seq_done_p || seq_err_prog_p) running_q <= 1'b0;
      bira_busy_q <= lane_bira_busy != '0;
      wdog_past   <= acc_wdog;
      if (!mfg) stopped_q <= 1'b0;
      else if (acc_cmd_abort_p || sched_seq_abort || sched_err_set[HB_ERR_WDOG] ||
               sched_err_set[HB_ERR_RELEASE]) begin
        stopped_q <= 1'b1;
      end
      if (!mfg || activity || stopped_q || acc_wdog == '0 || acc_wdog != wdog_past) idle_q <= 0;
      else idle_q <= idle_q + 1;
    end
  end

  // A test image is in the memories from the start of its broadcast until a table broadcast
  // has ended
  logic image_live_q;
  logic ready_past;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_live_q <= 1'b0;
      ready_past   <= 1'b0;
    end else begin
      if (sched_chain_start_p) image_live_q <= sched_image != 2'd0;
      ready_past <= sched_ready;
    end
  end

  wire image_out = image_live_q || rchain_busy || sched_chain_start_p;

  // Rules
  localparam int RULES = 30;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    OWNER_THROUGH_NONE,
    BUSY_OWNER,
    START_OWNER,
    ABORT_OWNER,
    REQ_OWNER,
    POR_TM_OWNER,
    POR_TM_UNTIL_READY,
    READY_STAYS,
    START_WINDOWS,
    START_LANES,
    START_SINGLE,
    REQ_IN_SESSION,
    LANES_IN_SESSION,
    REQ_AFTER_GNT_LOW,
    SESSION_STABLE,
    ALLOC_START,
    CHAIN_START,
    LOAD_START,
    SEQ_START_ALLOC_IDLE,
    UNREP_REPAIRED,
    DONE_IDLE,
    GRANT_FREE,
    SAFE_QUIET,
    SESSION_HELD,
    WDOG_BOUND,
    SPARE_QUIET,
    IMAGE_SESSION,
    SPARE_HELD,
    REQ_AFTER_TABLE,
    READY_AFTER_TABLE
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // One client at a time
    broken[OWNER_THROUGH_NONE] = sched_owner != owner_past && owner_past != HB_OWN_NONE &&
        sched_owner != HB_OWN_NONE;
    broken[BUSY_OWNER] = sched_busy && !owner_runs;
    broken[START_OWNER] = sched_seq_start_p && !owner_runs;
    broken[ABORT_OWNER] = sched_seq_abort && !owner_runs;
    broken[REQ_OWNER] = (|sched_req) && sched_owner != HB_OWN_MFG;
    broken[POR_TM_OWNER] = sched_por_tm && sched_owner != HB_OWN_POR;

    // Power-on holds every lane in test mode until ready
    broken[POR_TM_UNTIL_READY] = rst_past && !sched_ready && !sched_por_tm;
    broken[READY_STAYS] = ready_q && !(sched_ready && !sched_por_tm);

    // A session starts only on memories whose windows are set
    broken[START_WINDOWS] = sched_seq_start_p && !sched_por_tm &&
        (sched_lane_act & ~lane_window) != '0;
    broken[START_LANES] = sched_seq_start_p && sched_lane_act == '0;
    broken[START_SINGLE] = start_q && sched_seq_start_p;

    // Requests stay inside the session and never rise over a grant. A retest runs on part of
    // the session while every window of the session stays open.
    broken[REQ_IN_SESSION] = (sched_req & ~sched_session) != '0;
    broken[LANES_IN_SESSION] = sched_seq_start_p && !sched_por_tm &&
        (sched_lane_act & ~sched_session) != '0;
    broken[REQ_AFTER_GNT_LOW] = (sched_req & ~req_past & gnt_past) != '0;

    // Session settings hold while the sequencer runs
    broken[SESSION_STABLE] = seq_busy && (sched_lane_act != lane_act_past ||
        sched_seq_alg != alg_past || sched_seq_ustart != ustart_past ||
        sched_log_en != log_en_past || sched_bira_en != bira_en_past);

    // Fuse load, allocation and broadcast never overlap a pass or each other
    broken[ALLOC_START] = sched_alloc_start_p && !(!seq_busy && !alloc_busy && !rchain_busy &&
        owner_runs && sched_alloc_mask != '0);
    broken[CHAIN_START] = sched_chain_start_p && (seq_busy || alloc_busy || rchain_busy);
    broken[LOAD_START] = sched_fuse_load_p && !(!seq_busy && !rchain_busy &&
        (sched_owner == HB_OWN_POR || sched_owner == HB_OWN_NONE));
    broken[SEQ_START_ALLOC_IDLE] = sched_seq_start_p && alloc_busy;

    // A memory is never both repaired and unrepairable
    broken[UNREP_REPAIRED] = (sched_mem_unrep & sched_mem_repaired) != '0;
    broken[DONE_IDLE] = sched_done && sched_busy;

    // The in-field claim gets only a free engine, never against a run accepted with it, and
    // while it holds the engine the scheduler starts nothing of its own
    broken[GRANT_FREE] = sched_safe_grant_p && !(sched_owner == HB_OWN_NONE && !sched_busy &&
        sched_req == '0 && !acc_cmd_start_p);
    broken[SAFE_QUIET] = sched_owner == HB_OWN_SAFE && (sched_busy || sched_req != '0 ||
        sched_seq_start_p || sched_fuse_load_p || sched_chain_start_p || sched_alloc_start_p ||
        sched_lane_act != safe_lane_act);

    // A running session keeps every memory requested until the sequencer ends it
    broken[SESSION_HELD] = running_q && sched_owner == HB_OWN_MFG &&
        ((sched_lane_act & ~sched_req) != '0 || (req_past & ~sched_req) != '0);

    // ERR.WDOG within 3 cycles of the count reaching WDOG
    broken[WDOG_BOUND] = mfg && acc_wdog != '0 && idle_q > int'(acc_wdog) + 3;

    // A spare-test pass runs without the log and the analysis, and only on memories of the
    // session
    broken[SPARE_QUIET] = sched_spare_pass != 2'd0 && (sched_log_en || sched_bira_en ||
        (sched_lane_act & ~sched_session) != '0);

    // Test images go out only for a running client's session, which keeps its requests up
    // until the table is back, and ready rises only over the table
    broken[IMAGE_SESSION] = sched_chain_start_p && sched_image != 2'd0 &&
        !(owner_runs && sched_session != '0);
    broken[SPARE_HELD] = sched_owner == HB_OWN_MFG && image_live_q &&
        (sched_session & ~sched_req) != '0;
    broken[REQ_AFTER_TABLE] = (req_past & ~sched_req) != '0 && image_out;
    broken[READY_AFTER_TABLE] = sched_ready && !ready_past && image_out;
  end

  function automatic string rule_names(logic [RULES-1:0] rules);
    string names = "";
    rule_e rule;
    for (int index = 0; index < RULES; index++) begin
      rule = rule_e'(index);
      if (rules[index]) names = {names, " ", rule.name()};
    end
    return names;
  endfunction

  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_sched_chk: broken:%s", rule_names($sampled(broken)));

endmodule

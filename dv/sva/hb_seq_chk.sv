// Bound checks of the march sequencer
module hb_seq_chk (
    clk,
    rst_n,
    sched_seq_start_p,
    sched_seq_abort,
    lane_tag,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_bc_ops,
    seq_bc_nops,
    seq_bc_bg,
    seq_bc_prow,
    seq_bc_transparent,
    seq_bc_log_en,
    seq_bc_bira_en,
    seq_fetch_valid_s1,
    seq_elem_s1
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input logic clk;
  input logic rst_n;
  input logic sched_seq_start_p;
  input logic sched_seq_abort;
  input logic [HB_NMEM-1:0] lane_tag;
  input logic seq_busy;
  input logic seq_done_p;
  input logic seq_aborted;
  input logic seq_err_prog_p;
  input logic seq_bc_start;
  input logic seq_bc_tag;
  input logic seq_bc_run;
  input logic [HB_EL_OPS_W-1:0] seq_bc_ops;
  input logic [HB_EL_NOPS_W-1:0] seq_bc_nops;
  input logic [HB_EL_BG_W-1:0] seq_bc_bg;
  input logic [HB_EL_PROW_W-1:0] seq_bc_prow;
  input logic seq_bc_transparent;
  input logic seq_bc_log_en;
  input logic seq_bc_bira_en;
  input logic seq_fetch_valid_s1;
  input logic [HB_EL_W-1:0] seq_elem_s1;

  logic chk_accept;
  logic chk_all_match;
  logic chk_pending;
  logic chk_first;
  logic chk_matched;
  logic chk_bad_seen;
  logic chk_pair_listed;

  assign chk_accept = sched_seq_start_p && !seq_busy;
  assign chk_all_match = &(lane_tag ~^{HB_NMEM{seq_bc_tag}});

  // Pair among the listed operations of the broadcast element
  always_comb begin
    chk_pair_listed = 1'b0;
    for (int op = 0; op < HB_MAX_OPS; op++) begin
      if (op <= int'(seq_bc_nops) && seq_bc_ops[HB_OP_W*op+1+:2] == HB_OPK_PAIR) begin
        chk_pair_listed = 1'b1;
      end
    end
  end

  // Run bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pending <= 1'b0;
      chk_first <= 1'b0;
      chk_matched <= 1'b1;
      chk_bad_seen <= 1'b0;
    end else begin
      if (chk_accept) chk_pending <= 1'b1;
      else if (seq_done_p) chk_pending <= 1'b0;

      if (chk_accept) chk_first <= 1'b1;
      else if (seq_bc_start) chk_first <= 1'b0;

      chk_matched <= seq_bc_start ? 1'b0 : (chk_matched | chk_all_match);

      // Parity is recomputed here from the fetched word, not taken from the check stage
      if (seq_done_p || chk_accept) chk_bad_seen <= 1'b0;
      else if (seq_fetch_valid_s1 && ^seq_elem_s1) chk_bad_seen <= 1'b1;
    end
  end

  // Previous cycle
  logic tag_past;
  logic start_q;
  logic abort_q;
  logic done_q;

  always_ff @(posedge clk) tag_past <= seq_bc_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      start_q <= seq_bc_start;
      abort_q <= sched_seq_abort && seq_busy;
      done_q  <= seq_done_p;
    end
  end

  // Rules
  localparam int RULES = 14;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    BARRIER,
    TAG_TOGGLES,
    START_IN_RUN,
    START_PULSE,
    ABORT_STOPS,
    DONE_PENDING,
    START_FREE,
    DONE_PULSE,
    ERR_WITH_DONE,
    NO_START_AFTER_PARITY,
    PARITY_REPORTED,
    PAIR_ROW_DEFINED,
    NO_PAIR_ON_NPSF,
    ENABLES_IN_RUN
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Barrier, and the tag toggles with each start and only then
    broken[BARRIER] = seq_bc_start && !chk_first && !chk_matched;
    broken[TAG_TOGGLES] = seq_bc_start != (seq_bc_tag != tag_past);

    // Broadcast only inside a run, one cycle long, and none after an abort request
    broken[START_IN_RUN] = seq_bc_start && !(seq_busy && chk_pending && seq_bc_run);
    broken[START_PULSE] = start_q && seq_bc_start;
    broken[ABORT_STOPS] = abort_q && seq_bc_start;

    // One done per start
    broken[DONE_PENDING] = seq_done_p && !chk_pending;
    broken[START_FREE] = chk_accept && chk_pending;
    broken[DONE_PULSE] = done_q && seq_done_p;

    // Program errors come with done, and a parity error stops the broadcast and is reported
    broken[ERR_WITH_DONE] = seq_err_prog_p && !seq_done_p;
    broken[NO_START_AFTER_PARITY] = seq_bc_start && chk_bad_seen;
    broken[PARITY_REPORTED] = seq_done_p && chk_bad_seen && !seq_aborted && !seq_err_prog_p;

    // No broadcast element has the reserved partner row or a pair on a neighborhood background
    broken[PAIR_ROW_DEFINED] = seq_bc_start && seq_bc_prow == HB_PROW_RSVD;
    broken[NO_PAIR_ON_NPSF] = seq_bc_start && chk_pair_listed &&
        (seq_bc_bg == HB_BG_NPSF_A || seq_bc_bg == HB_BG_NPSF_B);

    // Log and analysis enables only inside a run that is not an in-field one, so no lane
    // counts the reads of the in-field self-check or restore
    broken[ENABLES_IN_RUN] = (!seq_busy || seq_bc_transparent) && (seq_bc_log_en || seq_bc_bira_en);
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
  else $error("hb_seq_chk: broken:%s", rule_names($sampled(broken)));

endmodule

// Repair pass results: the pass bound, the deferred pass and the entries behind a repair
module hb_tally_chk (
    clk,
    rst_n,
    session_clear_p,
    run_repair,
    retest_start_p,
    alloc_take_p,
    lane_act,
    alloc_new,
    lane_bira_defer,
    pass_count_q,
    pass_first,
    tally_retest_q,
    mem_unrep_q,
    mem_repaired_q
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int PASS_LIMIT = HB_SPARE_ROWS + HB_SPARE_COLS + 1;

  input wire clk;
  input wire rst_n;
  input wire session_clear_p;
  input wire run_repair;
  input wire retest_start_p;
  input wire alloc_take_p;
  input wire [NM-1:0] lane_act;
  input wire [NM-1:0] alloc_new;
  input wire [NM-1:0] lane_bira_defer;
  input wire [2:0] pass_count_q;
  input wire pass_first;
  input wire [NM-1:0] tally_retest_q;
  input wire [NM-1:0] mem_unrep_q;
  input wire [NM-1:0] mem_repaired_q;

  // Memories of the session with an entry or a deferred pass so far, and last cycle's
  // repaired set
  logic [NM-1:0] entry_q;
  logic [NM-1:0] deferred_q;
  logic [NM-1:0] repaired_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      deferred_q <= '0;
      repaired_past <= '0;
    end else begin
      repaired_past <= mem_repaired_q;
      if (session_clear_p) begin
        entry_q <= '0;
        deferred_q <= '0;
      end else if (alloc_take_p) begin
        entry_q <= entry_q | (lane_act & alloc_new);
        if (pass_first) deferred_q <= deferred_q | (lane_act & lane_bira_defer);
      end
    end
  end

  // Rules
  localparam int RULES = 6;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    PASS_BOUND,
    DEFER_FIRST_ONLY,
    DEFER_NEEDS_REPAIR,
    LATE_RETEST_DEFERRED,
    RETEST_REPAIRABLE,
    REPAIRED_ENTRY
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // A session never runs past pass R+C+2
    broken[PASS_BOUND] = pass_count_q == 3'd0 || int'(pass_count_q) > PASS_LIMIT + 1;

    // A pair-read fail is deferred only in pass 1 of a session with repair
    broken[DEFER_FIRST_ONLY] = alloc_take_p && !pass_first && (lane_act & lane_bira_defer) != '0;
    broken[DEFER_NEEDS_REPAIR] = alloc_take_p && !run_repair && (lane_act & lane_bira_defer) != '0;

    // Only a memory with a deferred pass is retested after pass R+C+1, and an unrepairable
    // memory is never retested
    broken[LATE_RETEST_DEFERRED] = retest_start_p && int'(pass_count_q) >= PASS_LIMIT &&
        (tally_retest_q & ~deferred_q) != '0;
    broken[RETEST_REPAIRABLE] = retest_start_p && (tally_retest_q & mem_unrep_q) != '0;

    // A memory is repaired only after an entry in its session
    broken[REPAIRED_ENTRY] = (mem_repaired_q & ~repaired_past & ~entry_q) != '0;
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
  else $error("hb_tally_chk: broken:%s", rule_names($sampled(broken)));

endmodule

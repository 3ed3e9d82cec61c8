// Deferred pair-read fails at the lane: kept out of the analysis, flagged, and credited once
module hb_defer_chk (
    clk,
    rst_n,
    sched_bira_clr_p,
    lane_bira_en_s0,
    lane_bira_defer_s0,
    agen_read_p,
    lane_cmp_fail_s1,
    cmp_pair_read_s1,
    bira_cmp_fail_s1,
    bira_credit_clean,
    lane_credit_drop,
    lane_idle,
    lane_bira_defer
);
  parameter int LANE = 0;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire lane_bira_en_s0;
  input wire lane_bira_defer_s0;
  input wire agen_read_p;
  input wire lane_cmp_fail_s1;
  input wire cmp_pair_read_s1;
  input wire bira_cmp_fail_s1;
  input wire bira_credit_clean;
  input wire lane_credit_drop;
  input wire lane_idle;
  input wire lane_bira_defer;

  wire  live = lane_bira_en_s0 && !sched_bira_clr_p;
  wire  deferred = lane_cmp_fail_s1 && cmp_pair_read_s1 && lane_bira_defer_s0;

  // Deferred fails of the pass, and reads that have neither given their credit back nor
  // reached the analysis
  logic seen_q;
  int   open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      open_q <= 0;
    end else begin
      if (sched_bira_clr_p) seen_q <= 1'b0;
      else if (lane_bira_en_s0 && deferred) seen_q <= 1'b1;
      if (!live) open_q <= 0;
      else
        open_q <= open_q + int'(agen_read_p) - int'(bira_credit_clean) - int'(lane_credit_drop) -
            int'(bira_cmp_fail_s1);
    end
  end

  // Rules
  localparam int RULES = 5;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    DEFER_KEPT_OUT,
    OTHER_FAILS_IN,
    DEFER_FLAG,
    CREDITS_BACK,
    CREDIT_ONCE
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // No fail of a pair's read enters the analysis in a deferred pass, and every other fail
    // does
    broken[DEFER_KEPT_OUT] = bira_cmp_fail_s1 && cmp_pair_read_s1 && lane_bira_defer_s0;
    broken[OTHER_FAILS_IN] = lane_cmp_fail_s1 && !deferred && !bira_cmp_fail_s1;

    // The lane reports a deferred pass exactly when one of its pair reads failed in it
    broken[DEFER_FLAG] = lane_bira_defer != seen_q;

    // A read gives its analysis credit back once, so none is open once the lane is idle
    broken[CREDITS_BACK] = live && lane_idle && open_q != 0;
    broken[CREDIT_ONCE] = open_q < 0;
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
  else $error("hb_defer_chk %0d: broken:%s", LANE, rule_names($sampled(broken)));

endmodule

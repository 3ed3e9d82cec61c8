// Lane invariants of the in-field test: its accesses stay inside the window and are never
// dropped, and nothing is counted against the memory
module hb_lane_safe_chk (
    clk,
    rst_n,
    lane_transparent_s0,
    safe_valid_s1,
    lane_window,
    lane_port_err_p,
    lane_cmp_fail_s1
);
  input wire clk;
  input wire rst_n;
  input wire lane_transparent_s0;
  input wire safe_valid_s1;
  input wire lane_window;
  input wire lane_port_err_p;
  input wire lane_cmp_fail_s1;

  localparam int RULES = 3;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    a_issue_in_window,
    a_no_drop,
    a_quiet
  } rule_e;

  logic [RULES-1:0] broken;

  // Case equality lets an unknown antecedent pass and an unknown consequent fail, as an
  // implication does.
  always_comb begin
    broken = '0;
    broken[a_issue_in_window] = safe_valid_s1 === 1'b1 && lane_window !== 1'b1;
    broken[a_no_drop] = lane_transparent_s0 === 1'b1 && lane_port_err_p !== 1'b0;
    broken[a_quiet] = lane_transparent_s0 === 1'b1 && lane_cmp_fail_s1 !== 1'b0;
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
  else $error("hb_lane_safe_chk %m: broken:%s", rule_names($sampled(broken)));

endmodule

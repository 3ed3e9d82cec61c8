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

  a_issue_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) safe_valid_s1 |-> lane_window);

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) lane_transparent_s0 |-> !lane_port_err_p);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) lane_transparent_s0 |-> !lane_cmp_fail_s1);

endmodule

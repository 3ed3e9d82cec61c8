// Binds the in-field lane checker into every lane
bind hb_lane hb_lane_safe_chk u_hb_lane_safe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_transparent_s0(lane_transparent_s0),
    .safe_valid_s1(safe_valid_s1),
    .lane_window(lane_window),
    .lane_port_err_p(lane_port_err_p),
    .lane_cmp_fail_s1(lane_cmp_fail_s1)
);

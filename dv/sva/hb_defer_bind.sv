// Binds the deferral checker into every lane
bind hb_lane hb_defer_chk #(
    .LANE(LANE)
) u_hb_defer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_bira_clr_p(sched_bira_clr_p),
    .lane_bira_en_s0(lane_bira_en_s0),
    .lane_bira_defer_s0(lane_bira_defer_s0),
    .agen_read_p(agen_read_p),
    .lane_cmp_fail_s1(lane_cmp_fail_s1),
    .cmp_pair_read_s1(cmp_pair_read_s1),
    .bira_cmp_fail_s1(bira_cmp_fail_s1),
    .bira_credit_clean(bira_credit_clean),
    .lane_credit_drop(lane_credit_drop),
    .lane_idle(lane_idle),
    .lane_bira_defer(lane_bira_defer)
);

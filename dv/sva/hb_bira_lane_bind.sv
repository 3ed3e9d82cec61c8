// Binds the analysis checker into every lane analysis unit
bind hb_bira_lane hb_bira_lane_chk #(
    .SR (SR),
    .SC (SC),
    .EV (EV),
    .KV (KV),
    .TW (TW),
    .SBW(SBW)
) u_hb_bira_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_bira_clr_p(sched_bira_clr_p),
    .bira_en(bira_en),
    .tab_valid(tab_valid),
    .lane_cmp_fail_s1(lane_cmp_fail_s1),
    .bira_accept_s1(bira_accept_s1),
    .bira_valid_s2(bira_valid_s2),
    .cell_left(cell_left),
    .slot_fill(slot_fill),
    .step_unrep(step_unrep),
    .bira_busy(bira_busy),
    .bira_fail(bira_fail),
    .bira_unrep(bira_unrep),
    .bira_new_valid(bira_new_valid),
    .bira_new_target(bira_new_target),
    .bira_store_valid(bira_store_valid),
    .bira_store_row(bira_store_row),
    .bira_store_bit(bira_store_bit)
);

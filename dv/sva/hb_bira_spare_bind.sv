// Binds the spare-test record checker into every hb_bira_spare
bind hb_bira_spare hb_bira_spare_chk #(
    .RAW(RAW),
    .DW (DW),
    .SR (SR),
    .SC (SC)
) u_hb_bira_spare_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_clr_p(sched_clr_p),
    .spare_clr_p(spare_clr_p),
    .rec_rows(rec_rows),
    .rec_cols(rec_cols),
    .tab_valid(tab_valid),
    .tab_target(tab_target),
    .lane_cmp_valid_s1(lane_cmp_valid_s1),
    .lane_cmp_bits_s1(lane_cmp_bits_s1),
    .lane_cmp_row_s1(lane_cmp_addr_s1[AW-1:CAW]),
    .spare_tested(spare_tested),
    .spare_count(spare_count),
    .spare_more(spare_more),
    .spare_pos(spare_pos)
);

// Binds the pass result checker into the scheduler's tally
bind hb_sched_tally hb_tally_chk u_hb_tally_chk (
    .clk(clk),
    .rst_n(rst_n),
    .session_clear_p(session_clear_p),
    .run_repair(run_repair),
    .retest_start_p(retest_start_p),
    .alloc_take_p(alloc_take_p),
    .lane_act(lane_act),
    .alloc_new(alloc_new),
    .lane_bira_defer(lane_bira_defer),
    .pass_count_q(pass_count_q),
    .pass_first(pass_first),
    .tally_retest_q(tally_retest_q),
    .mem_unrep_q(mem_unrep_q),
    .mem_repaired_q(mem_repaired_q)
);

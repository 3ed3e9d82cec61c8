// Binds the scheduler checker into every hb_sched
bind hb_sched hb_sched_chk u_hb_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_busy(seq_busy),
    .lane_window(lane_window),
    .own_gnt(own_gnt),
    .sched_seq_start_p(sched_seq_start_p),
    .sched_seq_alg(sched_seq_alg),
    .sched_seq_ustart(sched_seq_ustart),
    .sched_seq_abort(sched_seq_abort),
    .sched_log_en(sched_log_en),
    .sched_bira_en(sched_bira_en),
    .sched_lane_act(sched_lane_act),
    .sched_por_tm(sched_por_tm),
    .sched_req(sched_req),
    .sched_busy(sched_busy),
    .sched_done(sched_done),
    .sched_owner(sched_owner),
    .sched_ready(sched_ready)
);

// Binds the log checker into hb_log
bind hb_log hb_log_chk u_hb_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_clr_p(sched_clr_p),
    .log_act_q(log_act_q),
    .lane_take(lane_take),
    .rec_fail_s2(rec_fail_s2),
    .slot_valid_q(slot_valid_q),
    .log_count_q(log_count_q),
    .log_next_q(log_next_q),
    .log_write(log_write),
    .free_req_q(free_req_q),
    .free_hot(free_hot),
    .log_wait_q(log_wait_q),
    .log_err_q(log_err_q),
    .acc_win_wr(acc_win_wr),
    .acc_win_addr(acc_win_addr),
    .acc_win_strb0(acc_win_strb[0])
);

// Binds the in-field manager checker into hb_safe
bind hb_safe hb_safe_chk u_hb_safe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own_gnt(own_gnt),
    .safe_req(safe_req),
    .safe_claim(safe_claim),
    .sched_safe_grant_p(sched_safe_grant_p),
    .safe_seq_start_p(safe_seq_start_p),
    .safe_seq_abort(safe_seq_abort),
    .safe_check_p(safe_check_p),
    .safe_restore_p(safe_restore_p),
    .mem_q(mem_q),
    .window_q(window_q),
    .gnt_q(gnt_q),
    .in_window(in_window),
    .check_first(check_first),
    .check_second(check_second),
    .sig_word_q(sig_word_q),
    .sig_q(sig_q),
    .safe_check_mask(safe_check_mask),
    .lane_window(lane_window),
    .acc_safe_gnt_to(acc_safe_gnt_to)
);

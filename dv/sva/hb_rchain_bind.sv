// Binds the repair chain checker into every hb_rchain
bind hb_rchain hb_rchain_chk u_hb_rchain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_chain_start_p(sched_chain_start_p),
    .fuse_tab_valid(fuse_tab_valid),
    .fuse_tab_target(fuse_tab_target),
    .rep_shift(rep_shift),
    .rep_update(rep_update),
    .rep_capture(rep_capture),
    .rchain_busy(rchain_busy),
    .rchain_done_p(rchain_done_p),
    .rchain_err_p(rchain_err_p),
    .rep_sdi_first(rep_sdi_first)
);

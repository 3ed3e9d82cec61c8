// Binds the fuse controller checker into every hb_fuse
bind hb_fuse hb_fuse_chk u_hb_fuse_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_fuse_load_p(sched_fuse_load_p),
    .fuse_load_done_p(fuse_load_done_p),
    .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
    .fuse_ctl_busy(fuse_ctl_busy),
    .fuse_loaded(fuse_loaded),
    .fuse_err_p(fuse_err_p),
    .rchain_busy(rchain_busy),
    .fuse_status(fuse_status),
    .alloc_wr_p(alloc_wr_p),
    .alloc_wr_mem(alloc_wr_mem),
    .alloc_wr_spare(alloc_wr_spare),
    .fuse_tab_valid(fuse_tab_valid),
    .fuse_tab_target(fuse_tab_target),
    .fuse_tab_fused(fuse_tab_fused),
    .acc_win_rd(acc_win_rd),
    .fuse_win_rdata(fuse_win_rdata),
    .fuse_rd(fuse_rd),
    .fuse_pgm(fuse_pgm),
    .fuse_busy(fuse_busy)
);

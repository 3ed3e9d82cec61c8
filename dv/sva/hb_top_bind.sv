// Binds the BIST-domain reset checker into the top level
bind hb_top hb_rst_chk #(
    .UNITS(11)
) u_hb_rst_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bist_rst_n(bist_rst_n),
    .unit_rst_n({
      u_acc.u_regs.rst_n,
      u_acc.u_tap_rx.rst_n,
      u_acc.u_apb_rx.rst_n,
      u_sched.rst_n,
      u_safe.rst_n,
      u_repair.u_fuse.rst_n,
      u_repair.u_rchain.rst_n,
      u_repair.u_alloc.rst_n,
      u_engine.u_seq.rst_n,
      u_engine.g_lane[0].u_lane.rst_n,
      u_engine.u_log.rst_n
    })
);

// Binds the repair register and spare-test checker into the top level
bind hb_top hb_sched_image_chk u_hb_sched_image_chk (
    .clk(clk),
    .rst_n(bist_rst_n),
    .ready(ready),
    .lane_window(lane_window),
    .rep_shift(rep_shift),
    .rep_update(rep_update),
    .rep_sdi_first(u_repair.rep_sdi_first),
    .fuse_tab_valid(fuse_tab_valid),
    .fuse_tab_target(fuse_tab_target),
    .sched_image(sched_image),
    .sched_session(sched_session),
    .sched_spare_pass(sched_spare_pass),
    .lane_cmp_fail_s1(u_engine.lane_cmp_fail_s1),
    .lane_fail(lane_fail),
    .lane_fail_count(lane_fail_count),
    .log_next(log_status[15:8])
);

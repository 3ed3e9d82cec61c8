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
      u_fuse.rst_n,
      u_rchain.rst_n,
      u_alloc.rst_n,
      u_seq.rst_n,
      g_lane[0].u_lane.rst_n,
      u_log.rst_n
    })
);

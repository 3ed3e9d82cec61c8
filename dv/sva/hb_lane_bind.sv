// Binds the lane and port checkers into every lane
bind hb_lane hb_lane_chk #(
    .LANE(LANE)
) u_hb_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_bc_start(seq_bc_start),
    .seq_bc_tag(seq_bc_tag),
    .seq_bc_run(seq_bc_run),
    .seq_bc_abort(seq_bc_abort),
    .seq_bc_ops(seq_bc_ops),
    .seq_bc_nops(seq_bc_nops),
    .seq_bc_dir(seq_bc_dir),
    .seq_bc_order(seq_bc_order),
    .seq_bc_amode(seq_bc_amode),
    .seq_bc_hammer(seq_bc_hammer),
    .seq_bc_iter(seq_bc_iter),
    .seq_bc_skip(seq_bc_skip),
    .sched_lane_act(sched_lane_act),
    .agen_valid_s1(agen_valid_s1),
    .agen_rd_s1(agen_rd_s1),
    .agen_wr_s1(agen_wr_s1),
    .agen_cw_s1(agen_cw_s1),
    .agen_addr_s1(agen_addr_s1),
    .lane_tag(lane_tag),
    .lane_idle(lane_idle),
    .sched_clr_p(sched_clr_p),
    .lane_fail(lane_fail),
    .lane_fail_count(lane_fail_count)
);

bind hb_port hb_port_chk #(
    .AW(AW),
    .DW(DW),
    .CE_POL(CE_POL),
    .MASK_POL(MASK_POL)
) u_hb_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_por_tm(sched_por_tm),
    .own_req(own_req),
    .own_gnt(own_gnt),
    .port_window_q(port_window_q),
    .lane_window(lane_window),
    .lane_port_err_p(lane_port_err_p),
    .pin_valid(pin_valid),
    .pin_cw(pin_cw),
    .fn_ce(fn_ce),
    .fn_we(fn_we),
    .fn_addr(fn_addr),
    .fn_wdata(fn_wdata),
    .fn_bmask(fn_bmask),
    .fn_rdata(fn_rdata),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_wdata(mem_wdata),
    .mem_bmask(mem_bmask),
    .mem_rdata(mem_rdata)
);

// Port checker on the ports of the unit test, which has no lanes around them
bind hb_port hb_port_chk #(
    .AW(AW),
    .DW(DW),
    .CE_POL(CE_POL),
    .MASK_POL(MASK_POL),
    .STAGES(STAGES),
    .RLAT(RLAT)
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
    .mem_rdata(mem_rdata),
    .pin_rd(pin_op[OP_RD]),
    .port_ret_valid(port_ret_valid)
);

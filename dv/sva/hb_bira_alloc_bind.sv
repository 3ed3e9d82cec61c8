// Binds the allocator checker into hb_bira_alloc
bind hb_bira_alloc hb_bira_alloc_chk u_hb_bira_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_alloc_start_p(sched_alloc_start_p),
    .sched_alloc_mask(sched_alloc_mask),
    .lane_bira_fail(lane_bira_fail),
    .lane_spare_tested(lane_spare_tested),
    .lane_spare_count(lane_spare_count),
    .lane_spare_more(lane_spare_more),
    .lane_spare_pos(lane_spare_pos),
    .fuse_tab_valid(fuse_tab_valid),
    .fuse_tab_target(fuse_tab_target),
    .alloc_pick(pick),
    .alloc_pick_mem(mem_s2),
    .alloc_wr_p(alloc_wr_p),
    .alloc_wr_mem(alloc_wr_mem),
    .alloc_wr_spare(alloc_wr_spare),
    .alloc_wr_target(alloc_wr_target),
    .alloc_busy(alloc_busy),
    .alloc_done_p(alloc_done_p),
    .alloc_new(alloc_new),
    .alloc_unrep(alloc_unrep)
);

// Sequencer checks bound into every hb_seq
bind hb_seq hb_seq_chk u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_seq_start_p(sched_seq_start_p),
    .sched_seq_abort(sched_seq_abort),
    .lane_tag(lane_tag),
    .seq_busy(seq_busy),
    .seq_done_p(seq_done_p),
    .seq_aborted(seq_aborted),
    .seq_err_prog_p(seq_err_prog_p),
    .seq_bc_start(seq_bc_start),
    .seq_bc_tag(seq_bc_tag),
    .seq_bc_run(seq_bc_run),
    .seq_bc_ops(seq_bc_ops),
    .seq_bc_nops(seq_bc_nops),
    .seq_bc_bg(seq_bc_bg),
    .seq_bc_prow(seq_bc_pair[HB_PAIR_PROW_LSB+:HB_EL_PROW_W]),
    .seq_bc_transparent(seq_bc_transparent),
    .seq_bc_log_en(seq_bc_log_en),
    .seq_bc_bira_en(seq_bc_bira_en),
    .seq_fetch_valid_s1(seq_fetch_valid_s1),
    .seq_elem_s1(seq_elem_s1)
);

rtl/lib/hb_sync.v
rtl/lib/hb_rst_sync.v
rtl/lib/hb_ram_flop.v
rtl/acc/hb_tap.v
rtl/acc/hb_apb.v
rtl/acc/hb_xing_tx.v
rtl/acc/hb_xing_rx.v
rtl/acc/hb_regs.v
rtl/acc/hb_acc.v
rtl/sched/hb_sched_pack.v
rtl/sched/hb_sched_tally.v
rtl/sched/hb_sched_run.v
rtl/sched/hb_sched.v
rtl/seq/hb_seq_rom.v
rtl/seq/hb_seq_lanes.v
rtl/seq/hb_seq.v
rtl/lane/hb_addr_map.v
rtl/lane/hb_addr_scramble.v
rtl/lane/hb_agen.v
rtl/lane/hb_dgen.v
rtl/lane/hb_port.v
rtl/lane/hb_cmp_lane.v
rtl/lane/hb_lane_port.v
rtl/lane/hb_safe_lane.v
rtl/bira/hb_bira_word.v
rtl/repair/hb_fuse.v
rtl/repair/hb_rchain.v
rtl/bira/hb_bira_lane_queue.v
rtl/bira/hb_bira_lane_pick.v
rtl/bira/hb_bira_lane_step.v
rtl/bira/hb_bira_lane.v
rtl/bira/hb_bira_spare.v
rtl/lane/hb_lane.v
rtl/cmp/hb_log.v
rtl/safe/hb_safe.v
rtl/bira/hb_bira_cells.v
rtl/bira/hb_bira_order.v
rtl/bira/hb_bira_best.v
rtl/bira/hb_bira_alloc.v
rtl/repair/hb_repair.v
rtl/hb_engine.v
rtl/hb_top.v

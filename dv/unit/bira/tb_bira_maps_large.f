+incdir+rtl/cfg/large
+incdir+rtl/include
rtl/bira/hb_bira_word.v
rtl/bira/hb_bira_lane_queue.v
rtl/bira/hb_bira_lane_pick.v
rtl/bira/hb_bira_lane_step.v
rtl/bira/hb_bira_lane.v
rtl/bira/hb_bira_cells.v
rtl/bira/hb_bira_order.v
rtl/bira/hb_bira_best.v
rtl/bira/hb_bira_alloc.v
dv/sva/hb_bira_lane_chk.sv
dv/sva/hb_bira_lane_bind.sv
dv/sva/hb_bira_alloc_chk.sv
dv/sva/hb_bira_alloc_bind.sv
dv/unit/bira/tb_bira_maps.v

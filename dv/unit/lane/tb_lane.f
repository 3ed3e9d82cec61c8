+incdir+rtl/cfg/small
+incdir+rtl/include
+incdir+dv/unit/lane
rtl/lane/hb_addr_map.v
rtl/lane/hb_addr_scramble.v
rtl/lane/hb_agen.v
rtl/lane/hb_dgen.v
rtl/lane/hb_port.v
rtl/lane/hb_cmp_lane.v
rtl/lane/hb_lane_port.v
rtl/lane/hb_safe_lane.v
rtl/bira/hb_bira_word.v
rtl/bira/hb_bira_lane_queue.v
rtl/bira/hb_bira_lane_pick.v
rtl/bira/hb_bira_lane_step.v
rtl/bira/hb_bira_lane.v
rtl/bira/hb_bira_spare.v
rtl/lane/hb_lane.v
dv/sva/hb_port_chk.sv
dv/sva/hb_lane_chk.sv
dv/sva/hb_lane_bind.sv
dv/sva/hb_defer_chk.sv
dv/sva/hb_defer_bind.sv
dv/unit/lane/tb_lane.sv

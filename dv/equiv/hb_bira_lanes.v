// Analysis and spare-test recorder of every lane at its build's parameters, each with inputs
// of its own, as a top for equivalence runs
module hb_bira_lanes (
    clk,
    rst_n,
    bira_clr_p,
    bira_en,
    bira_tab_valid,
    bira_tab_target,
    bira_spare_flag,
    bira_spare_more,
    bira_read_p,
    bira_credit_clean,
    bira_credit_drop,
    bira_cmp_fail_s1,
    bira_cmp_defer_s1,
    bira_cmp_bits_s1,
    bira_cmp_addr_s1,
    bira_hold,
    bira_busy,
    bira_fail,
    bira_defer,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit,
    spare_sched_clr_p,
    spare_clr_p,
    spare_pass,
    spare_act,
    spare_tab_valid,
    spare_tab_target,
    spare_cmp_valid_s1,
    spare_cmp_bits_s1,
    spare_cmp_addr_s1,
    spare_quiet,
    spare_tested,
    spare_count,
    spare_more,
    spare_pos,
    spare_flag,
    image1_valid,
    image1_target,
    image2_valid,
    image2_target
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer E = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer EV = (E > 0) ? E : 1;
  localparam integer TW = HB_TARGET_W;

  input wire clk;
  input wire rst_n;

  // Analysis
  input wire [NM-1:0] bira_clr_p;
  input wire [NM-1:0] bira_en;
  input wire [NM*S-1:0] bira_tab_valid;
  input wire [NM*S*TW-1:0] bira_tab_target;
  input wire [NM*S-1:0] bira_spare_flag;
  input wire [NM*S-1:0] bira_spare_more;
  input wire [NM-1:0] bira_read_p;
  input wire [NM-1:0] bira_credit_clean;
  input wire [NM-1:0] bira_credit_drop;
  input wire [NM-1:0] bira_cmp_fail_s1;
  input wire [NM-1:0] bira_cmp_defer_s1;
  input wire [HB_DW_SUM-1:0] bira_cmp_bits_s1;
  input wire [HB_AW_SUM-1:0] bira_cmp_addr_s1;
  output wire [NM-1:0] bira_hold;
  output wire [NM-1:0] bira_busy;
  output wire [NM-1:0] bira_fail;
  output wire [NM-1:0] bira_defer;
  output wire [NM-1:0] bira_unrep;
  output wire [NM*S-1:0] bira_new_valid;
  output wire [NM*S*TW-1:0] bira_new_target;
  output wire [NM*EV-1:0] bira_store_valid;
  output wire [NM*EV*TW-1:0] bira_store_row;
  output wire [NM*EV*7-1:0] bira_store_bit;

  // Spare test
  input wire [NM-1:0] spare_sched_clr_p;
  input wire [NM-1:0] spare_clr_p;
  input wire [NM*2-1:0] spare_pass;
  input wire [NM-1:0] spare_act;
  input wire [NM*S-1:0] spare_tab_valid;
  input wire [NM*S*TW-1:0] spare_tab_target;
  input wire [NM-1:0] spare_cmp_valid_s1;
  input wire [HB_DW_SUM-1:0] spare_cmp_bits_s1;
  input wire [HB_AW_SUM-1:0] spare_cmp_addr_s1;
  output wire [NM-1:0] spare_quiet;
  output wire [NM*S-1:0] spare_tested;
  output wire [NM*2*S-1:0] spare_count;
  output wire [NM*S-1:0] spare_more;
  output wire [NM*2*S*TW-1:0] spare_pos;
  output wire [NM*S-1:0] spare_flag;
  output wire [NM*S-1:0] image1_valid;
  output wire [NM*S*TW-1:0] image1_target;
  output wire [NM*S-1:0] image2_valid;
  output wire [NM*S*TW-1:0] image2_target;

  genvar lane;
  generate
    for (lane = 0; lane < NM; lane = lane + 1) begin : g_lane
      localparam integer AOFF = HB_MEM_AOFF[16*lane+:16];
      localparam integer DOFF = HB_MEM_DOFF[16*lane+:16];
      localparam integer AW = HB_MEM_AW[16*lane+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane+:16];

      hb_bira_lane #(
          .LANE(lane)
      ) u_bira (
          .clk(clk),
          .rst_n(rst_n),
          .sched_bira_clr_p(bira_clr_p[lane]),
          .bira_en(bira_en[lane]),
          .tab_valid(bira_tab_valid[lane*S+:S]),
          .tab_target(bira_tab_target[lane*S*TW+:S*TW]),
          .spare_flag(bira_spare_flag[lane*S+:S]),
          .spare_more(bira_spare_more[lane*S+:S]),
          .lane_read_p(bira_read_p[lane]),
          .lane_credit_clean(bira_credit_clean[lane]),
          .lane_credit_drop(bira_credit_drop[lane]),
          .lane_cmp_fail_s1(bira_cmp_fail_s1[lane]),
          .lane_cmp_defer_s1(bira_cmp_defer_s1[lane]),
          .lane_cmp_bits_s1(bira_cmp_bits_s1[DOFF+:DW]),
          .lane_cmp_addr_s1(bira_cmp_addr_s1[AOFF+:AW]),
          .bira_hold(bira_hold[lane]),
          .bira_busy(bira_busy[lane]),
          .bira_fail(bira_fail[lane]),
          .bira_defer(bira_defer[lane]),
          .bira_unrep(bira_unrep[lane]),
          .bira_new_valid(bira_new_valid[lane*S+:S]),
          .bira_new_target(bira_new_target[lane*S*TW+:S*TW]),
          .bira_store_valid(bira_store_valid[lane*EV+:EV]),
          .bira_store_row(bira_store_row[lane*EV*TW+:EV*TW]),
          .bira_store_bit(bira_store_bit[lane*EV*7+:EV*7])
      );

      hb_bira_spare #(
          .LANE(lane)
      ) u_spare (
          .clk(clk),
          .rst_n(rst_n),
          .sched_clr_p(spare_sched_clr_p[lane]),
          .spare_clr_p(spare_clr_p[lane]),
          .spare_pass(spare_pass[lane*2+:2]),
          .lane_act(spare_act[lane]),
          .tab_valid(spare_tab_valid[lane*S+:S]),
          .tab_target(spare_tab_target[lane*S*TW+:S*TW]),
          .lane_cmp_valid_s1(spare_cmp_valid_s1[lane]),
          .lane_cmp_bits_s1(spare_cmp_bits_s1[DOFF+:DW]),
          .lane_cmp_addr_s1(spare_cmp_addr_s1[AOFF+:AW]),
          .spare_quiet(spare_quiet[lane]),
          .spare_tested(spare_tested[lane*S+:S]),
          .spare_count(spare_count[lane*2*S+:2*S]),
          .spare_more(spare_more[lane*S+:S]),
          .spare_pos(spare_pos[lane*2*S*TW+:2*S*TW]),
          .spare_flag(spare_flag[lane*S+:S]),
          .image1_valid(image1_valid[lane*S+:S]),
          .image1_target(image1_target[lane*S*TW+:S*TW]),
          .image2_valid(image2_valid[lane*S+:S]),
          .image2_target(image2_target[lane*S*TW+:S*TW])
      );
    end
  endgenerate

endmodule

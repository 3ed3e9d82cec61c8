// Every analysis lane of a build and the shared allocator, wired as in hb_top. Each read
// compares in the cycle it is presented.
module tb_bira_maps (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    fuse_tab_valid,
    fuse_tab_target,
    lane_read_p,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    sched_alloc_start_p,
    sched_alloc_mask,
    lane_bira_hold,
    lane_bira_busy,
    lane_bira_fail,
    lane_bira_unrep,
    lane_bira_new_valid,
    lane_bira_new_target,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    alloc_busy,
    alloc_done_p,
    alloc_new,
    alloc_unrep
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [HB_NMEM*SPARES-1:0] fuse_tab_valid;
  input wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] fuse_tab_target;
  input wire [HB_NMEM-1:0] lane_read_p;
  input wire [HB_NMEM-1:0] lane_cmp_fail_s1;
  input wire [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  input wire [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  input wire [HB_NMEM*SPARES-1:0] lane_spare_tested;
  input wire [HB_NMEM*SPARES*2-1:0] lane_spare_count;
  input wire [HB_NMEM*SPARES-1:0] lane_spare_more;
  input wire [HB_NMEM*SPARES*2*HB_TARGET_W-1:0] lane_spare_pos;
  input wire sched_alloc_start_p;
  input wire [HB_NMEM-1:0] sched_alloc_mask;
  output wire [HB_NMEM-1:0] lane_bira_hold;
  output wire [HB_NMEM-1:0] lane_bira_busy;
  output wire [HB_NMEM-1:0] lane_bira_fail;
  output wire [HB_NMEM-1:0] lane_bira_unrep;
  output wire [HB_NMEM*SPARES-1:0] lane_bira_new_valid;
  output wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  output wire alloc_wr_p;
  output wire [4:0] alloc_wr_mem;
  output wire [1:0] alloc_wr_spare;
  output wire [HB_TARGET_W-1:0] alloc_wr_target;
  output wire alloc_busy;
  output wire alloc_done_p;
  output wire [HB_NMEM-1:0] alloc_new;
  output wire [HB_NMEM-1:0] alloc_unrep;

  wire [HB_NMEM*STORE_V-1:0] lane_bira_store_valid;
  wire [HB_NMEM*STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  wire [HB_NMEM*STORE_V*7-1:0] lane_bira_store_bit;

  // Must-repair inputs, a spare with recorded fails
  wire [HB_NMEM*SPARES-1:0] lane_spare_flag;
  genvar spare_index;
  generate
    for (spare_index = 0; spare_index < HB_NMEM * SPARES; spare_index = spare_index + 1) begin : g_flag
      assign lane_spare_flag[spare_index] = |lane_spare_count[2*spare_index+:2];
    end
  endgenerate

  // Analysis lanes
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < HB_NMEM; lane_index = lane_index + 1) begin : g_lane
      localparam integer AOFF = HB_MEM_AOFF[16*lane_index+:16];
      localparam integer DOFF = HB_MEM_DOFF[16*lane_index+:16];
      localparam integer AW = HB_MEM_AW[16*lane_index+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane_index+:16];

      hb_bira_lane #(
          .LANE(lane_index)
      ) u_bira (
          .clk(clk),
          .rst_n(rst_n),
          .sched_bira_clr_p(sched_bira_clr_p),
          .bira_en(bira_en),
          .tab_valid(fuse_tab_valid[SPARES*lane_index+:SPARES]),
          .tab_target(fuse_tab_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .spare_flag(lane_spare_flag[SPARES*lane_index+:SPARES]),
          .spare_more(lane_spare_more[SPARES*lane_index+:SPARES]),
          .lane_read_p(lane_read_p[lane_index]),
          .lane_credit_clean(lane_read_p[lane_index] && !lane_cmp_fail_s1[lane_index]),
          .lane_credit_drop(1'b0),
          .lane_cmp_fail_s1(lane_cmp_fail_s1[lane_index]),
          .lane_cmp_defer_s1(1'b0),
          .lane_cmp_bits_s1(lane_cmp_bits_s1[DOFF+:DW]),
          .lane_cmp_addr_s1(lane_cmp_addr_s1[AOFF+:AW]),
          .bira_hold(lane_bira_hold[lane_index]),
          .bira_busy(lane_bira_busy[lane_index]),
          .bira_fail(lane_bira_fail[lane_index]),
          .bira_unrep(lane_bira_unrep[lane_index]),
          .bira_new_valid(lane_bira_new_valid[SPARES*lane_index+:SPARES]),
          .bira_new_target(lane_bira_new_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .bira_store_valid(lane_bira_store_valid[STORE_V*lane_index+:STORE_V]),
          .bira_store_row(lane_bira_store_row[STORE_V*HB_TARGET_W*lane_index+:STORE_V*HB_TARGET_W]),
          .bira_store_bit(lane_bira_store_bit[STORE_V*7*lane_index+:STORE_V*7])
      );
    end
  endgenerate

  // Shared allocator
  hb_bira_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .sched_alloc_start_p(sched_alloc_start_p),
      .sched_alloc_mask(sched_alloc_mask),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_unrep(lane_bira_unrep),
      .lane_bira_new_valid(lane_bira_new_valid),
      .lane_bira_new_target(lane_bira_new_target),
      .lane_bira_store_valid(lane_bira_store_valid),
      .lane_bira_store_row(lane_bira_store_row),
      .lane_bira_store_bit(lane_bira_store_bit),
      .lane_spare_tested(lane_spare_tested),
      .lane_spare_count(lane_spare_count),
      .lane_spare_more(lane_spare_more),
      .lane_spare_pos(lane_spare_pos),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .alloc_busy(alloc_busy),
      .alloc_done_p(alloc_done_p),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep)
  );

endmodule

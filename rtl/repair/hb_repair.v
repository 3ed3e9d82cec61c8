// Repair side of the block: the repair table with its fuse controller, the spare allocator
// and the repair chain. The allocator writes new spares into the table, and the chain shifts
// either the table or, for the memories of a spare-test session, the lanes' test images. We
// also derive here which memories still have a free spare row or column.
module hb_repair (
    clk,
    rst_n,
    sched_fuse_load_p,
    sched_chain_start_p,
    sched_alloc_start_p,
    sched_alloc_mask,
    sched_image,
    sched_session,
    acc_cmd_fuse_append_p,
    acc_win_rd,
    acc_win_addr,
    fuse_win_rdata,
    lane_bira_fail,
    lane_bira_unrep,
    lane_bira_new_valid,
    lane_bira_new_target,
    lane_bira_store_valid,
    lane_bira_store_row,
    lane_bira_store_bit,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    lane_image1_valid,
    lane_image1_target,
    lane_image2_valid,
    lane_image2_target,
    fuse_load_done_p,
    fuse_loaded,
    fuse_err_p,
    fuse_status,
    fuse_tab_valid,
    fuse_tab_target,
    tab_free_row,
    tab_free_col,
    rchain_busy,
    rchain_done_p,
    rchain_err_p,
    repair_err_mem_q,
    alloc_busy,
    alloc_done_p,
    alloc_new,
    alloc_unrep,
    rep_shift,
    rep_update,
    rep_capture,
    rep_sdi,
    rep_sdo,
    fuse_addr,
    fuse_rd,
    fuse_rdata,
    fuse_pgm,
    fuse_pgm_bit,
    fuse_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  input wire clk;
  input wire rst_n;

  // Scheduler steps
  input wire sched_fuse_load_p;
  input wire sched_chain_start_p;
  input wire sched_alloc_start_p;
  input wire [HB_NMEM-1:0] sched_alloc_mask;
  input wire [1:0] sched_image;
  input wire [HB_NMEM-1:0] sched_session;

  // Register file
  input wire acc_cmd_fuse_append_p;
  input wire acc_win_rd;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  output wire [31:0] fuse_win_rdata;

  // Lane analysis and spare test
  input wire [HB_NMEM-1:0] lane_bira_fail;
  input wire [HB_NMEM-1:0] lane_bira_unrep;
  input wire [HB_NMEM*SPARES-1:0] lane_bira_new_valid;
  input wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  input wire [HB_NMEM*STORE_V-1:0] lane_bira_store_valid;
  input wire [HB_NMEM*STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  input wire [HB_NMEM*STORE_V*7-1:0] lane_bira_store_bit;
  input wire [HB_NMEM*SPARES-1:0] lane_spare_tested;
  input wire [HB_NMEM*2*SPARES-1:0] lane_spare_count;
  input wire [HB_NMEM*SPARES-1:0] lane_spare_more;
  input wire [HB_NMEM*2*SPARES*HB_TARGET_W-1:0] lane_spare_pos;
  input wire [HB_NMEM*SPARES-1:0] lane_image1_valid;
  input wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image1_target;
  input wire [HB_NMEM*SPARES-1:0] lane_image2_valid;
  input wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image2_target;

  // Repair table
  output wire fuse_load_done_p;
  output wire fuse_loaded;
  output wire fuse_err_p;
  output wire [31:0] fuse_status;
  output wire [HB_NMEM*SPARES-1:0] fuse_tab_valid;
  output wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] fuse_tab_target;
  output wire [HB_NMEM-1:0] tab_free_row;
  output wire [HB_NMEM-1:0] tab_free_col;

  // Chain and allocator status
  output wire rchain_busy;
  output wire rchain_done_p;
  output wire rchain_err_p;
  output reg [4:0] repair_err_mem_q;
  output wire alloc_busy;
  output wire alloc_done_p;
  output wire [HB_NMEM-1:0] alloc_new;
  output wire [HB_NMEM-1:0] alloc_unrep;

  // Repair chain
  output wire rep_shift;
  output wire rep_update;
  output wire rep_capture;
  output wire [HB_NMEM-1:0] rep_sdi;
  input wire [HB_NMEM-1:0] rep_sdo;

  // Fuse macro
  output wire [HB_FUSE_AW-1:0] fuse_addr;
  output wire fuse_rd;
  input wire [31:0] fuse_rdata;
  output wire fuse_pgm;
  output wire [4:0] fuse_pgm_bit;
  input wire fuse_busy;

  // Table writes of the allocator
  wire alloc_wr_p;
  wire [4:0] alloc_wr_mem;
  wire [1:0] alloc_wr_spare;
  wire [HB_TARGET_W-1:0] alloc_wr_target;

  // Chain source
  wire [HB_NMEM*SPARES-1:0] chain_tab_valid;
  wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] chain_tab_target;
  wire rep_sdi_first;

  // Readback errors
  wire [4:0] rchain_err_mem;

  // Outputs that no unit reads
  wire fuse_ctl_busy;
  wire [HB_NMEM*SPARES-1:0] fuse_tab_fused;
  wire repair_unused = ^{fuse_ctl_busy, fuse_tab_fused};

  // Repair chain runs through the memories in index order
  genvar chain_index;
  assign rep_sdi[0] = rep_sdi_first;
  generate
    for (chain_index = 1; chain_index < HB_NMEM; chain_index = chain_index + 1) begin : g_chain
      assign rep_sdi[chain_index] = rep_sdo[chain_index-1];
    end
  endgenerate

  // Chain source and free spares per memory
  // Memories of the session take the test image of the scheduler's step, every other memory
  // its table entries.
  genvar source_index;
  generate
    for (source_index = 0; source_index < HB_NMEM; source_index = source_index + 1) begin : g_source
      localparam integer FIRST = SPARES * source_index;
      localparam integer WIDE = SPARES * HB_TARGET_W;
      wire take_image1 = sched_session[source_index] & (sched_image == 2'd1);
      wire take_image2 = sched_session[source_index] & (sched_image == 2'd2);

      assign chain_tab_valid[FIRST+:SPARES] = take_image1 ? lane_image1_valid[FIRST+:SPARES] :
          take_image2 ? lane_image2_valid[FIRST+:SPARES] : fuse_tab_valid[FIRST+:SPARES];
      assign chain_tab_target[WIDE*source_index+:WIDE] = take_image1 ?
          lane_image1_target[WIDE*source_index+:WIDE] : take_image2 ?
          lane_image2_target[WIDE*source_index+:WIDE] : fuse_tab_target[WIDE*source_index+:WIDE];
      assign tab_free_row[source_index] = ~&fuse_tab_valid[FIRST+:HB_SPARE_ROWS];
      if (HB_SPARE_COLS > 0) begin : g_cols
        assign tab_free_col[source_index] = ~&fuse_tab_valid[FIRST+HB_SPARE_ROWS+:HB_SPARE_COLS];
      end else begin : g_no_cols
        assign tab_free_col[source_index] = 1'b0;
      end
    end
  endgenerate

  hb_fuse u_fuse (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(fuse_ctl_busy),
      .fuse_loaded(fuse_loaded),
      .fuse_err_p(fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .fuse_tab_fused(fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(fuse_win_rdata),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

  hb_rchain u_rchain (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(chain_tab_valid),
      .fuse_tab_target(chain_tab_target),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi_first(rep_sdi_first),
      .rep_sdo_last(rep_sdo[HB_NMEM-1]),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .rchain_err_mem(rchain_err_mem)
  );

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

  // Repair readback errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) repair_err_mem_q <= 5'd0;
    else if (rchain_err_p) repair_err_mem_q <= rchain_err_mem;
  end

endmodule

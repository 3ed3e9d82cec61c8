// Test engine: the sequencer, one lane per memory and the diagnosis log. The sequencer
// broadcasts each element to every lane and waits at its barrier until all of them have
// issued it, while each lane sweeps its own memory and compares. The log takes the lanes'
// fails in operation order and hands credits back to the logged lane. The memory pins and
// functional masters are cut per lane at the offsets of the memory table.
module hb_engine (
    clk,
    rst_n,
    seq_start_p,
    seq_abort,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_bira_defer,
    sched_lane_act,
    sched_por_tm,
    sched_clr_p,
    sched_bira_clr_p,
    sched_spare_pass,
    sched_spare_clr_p,
    sched_session,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    seq_win_rdata,
    log_win_rdata,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_progress,
    seq_cur_elem,
    log_status,
    log_wait,
    log_err_p,
    fuse_tab_valid,
    fuse_tab_target,
    safe_check_p,
    safe_restore_p,
    safe_check_mask,
    fn_ce,
    fn_we,
    fn_addr,
    fn_waddr,
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
    mem_waddr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    own_req,
    own_gnt,
    lane_window,
    port_err_any_s1,
    port_err_mem_s1,
    lane_fail,
    lane_fail_count,
    lane_bira_busy,
    lane_bira_fail,
    lane_bira_defer,
    lane_bira_unrep,
    lane_bira_new_valid,
    lane_bira_new_target,
    lane_bira_store_valid,
    lane_bira_store_row,
    lane_bira_store_bit,
    lane_sig_valid,
    lane_sig_data,
    lane_restore_done_p,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    lane_image1_valid,
    lane_image1_target,
    lane_image2_valid,
    lane_image2_target
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  input wire clk;
  input wire rst_n;

  // Engine control
  input wire seq_start_p;
  input wire seq_abort;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_transparent;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire sched_bira_defer;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire sched_por_tm;
  input wire sched_clr_p;
  input wire sched_bira_clr_p;
  input wire [1:0] sched_spare_pass;
  input wire sched_spare_clr_p;
  input wire [HB_NMEM-1:0] sched_session;

  // Window bus
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  output wire [31:0] seq_win_rdata;
  output wire [31:0] log_win_rdata;

  // Sequencer and log status
  output wire seq_busy;
  output wire seq_done_p;
  output wire seq_aborted;
  output wire seq_err_prog_p;
  output wire seq_progress;
  output wire [HB_PROG_AW-1:0] seq_cur_elem;
  output wire [31:0] log_status;
  output wire log_wait;
  output wire log_err_p;

  // Repair table
  input wire [HB_NMEM*SPARES-1:0] fuse_tab_valid;
  input wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] fuse_tab_target;

  // In-field manager
  input wire safe_check_p;
  input wire safe_restore_p;
  input wire [HB_MISR_W-1:0] safe_check_mask;

  // Functional masters
  input wire [HB_NMEM-1:0] fn_ce;
  input wire [HB_NMEM-1:0] fn_we;
  input wire [HB_AW_SUM-1:0] fn_addr;
  input wire [HB_WAW_SUM-1:0] fn_waddr;
  input wire [HB_DW_SUM-1:0] fn_wdata;
  input wire [HB_DW_SUM-1:0] fn_bmask;
  output wire [HB_DW_SUM-1:0] fn_rdata;

  // Memory pins
  output wire [HB_NMEM-1:0] mem_ce;
  output wire [HB_NMEM-1:0] mem_we;
  output wire [HB_AW_SUM-1:0] mem_addr;
  output wire [HB_WAW_SUM-1:0] mem_waddr;
  output wire [HB_DW_SUM-1:0] mem_wdata;
  output wire [HB_DW_SUM-1:0] mem_bmask;
  input wire [HB_DW_SUM-1:0] mem_rdata;

  // Memory ownership
  input wire [HB_NMEM-1:0] own_req;
  input wire [HB_NMEM-1:0] own_gnt;

  // Port errors
  output reg port_err_any_s1;
  output reg [4:0] port_err_mem_s1;

  // Lane results
  output wire [HB_NMEM-1:0] lane_window;
  output wire [HB_NMEM-1:0] lane_fail;
  output wire [HB_NMEM*HB_MS_COUNT_W-1:0] lane_fail_count;
  output wire [HB_NMEM-1:0] lane_bira_busy;
  output wire [HB_NMEM-1:0] lane_bira_fail;
  output wire [HB_NMEM-1:0] lane_bira_defer;
  output wire [HB_NMEM-1:0] lane_bira_unrep;
  output wire [HB_NMEM*SPARES-1:0] lane_bira_new_valid;
  output wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  output wire [HB_NMEM*STORE_V-1:0] lane_bira_store_valid;
  output wire [HB_NMEM*STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  output wire [HB_NMEM*STORE_V*7-1:0] lane_bira_store_bit;
  output wire [HB_NMEM-1:0] lane_sig_valid;
  output wire [HB_DW_SUM-1:0] lane_sig_data;
  output wire [HB_NMEM-1:0] lane_restore_done_p;
  output wire [HB_NMEM*SPARES-1:0] lane_spare_tested;
  output wire [HB_NMEM*2*SPARES-1:0] lane_spare_count;
  output wire [HB_NMEM*SPARES-1:0] lane_spare_more;
  output wire [HB_NMEM*2*SPARES*HB_TARGET_W-1:0] lane_spare_pos;
  output wire [HB_NMEM*SPARES-1:0] lane_image1_valid;
  output wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image1_target;
  output wire [HB_NMEM*SPARES-1:0] lane_image2_valid;
  output wire [HB_NMEM*SPARES*HB_TARGET_W-1:0] lane_image2_target;

  // Broadcast
  wire seq_bc_start;
  wire seq_bc_tag;
  wire seq_bc_run;
  wire seq_bc_abort;
  wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  wire seq_bc_dir;
  wire seq_bc_order;
  wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  wire [HB_EL_BG_W-1:0] seq_bc_bg;
  wire [15:0] seq_bc_hammer;
  wire [15:0] seq_bc_iter;
  wire [HB_NMEM-1:0] seq_bc_skip;
  wire [HB_PROG_AW-1:0] seq_bc_elem;
  wire seq_bc_transparent;
  wire seq_bc_log_en;
  wire seq_bc_bira_en;
  wire [HB_PAIR_W-1:0] seq_bc_pair;

  // Barrier and port errors
  wire [HB_NMEM-1:0] lane_tag;
  wire [HB_NMEM-1:0] lane_idle;
  wire [HB_NMEM-1:0] lane_port_err_p;

  // Compare results and log credits
  wire [HB_NMEM-1:0] lane_cmp_valid_s1;
  wire [HB_NMEM-1:0] lane_cmp_fail_s1;
  wire [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  wire [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  wire [HB_NMEM*HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  wire [HB_NMEM*HB_PROG_AW-1:0] lane_cmp_elem_s1;
  wire [HB_NMEM*16-1:0] lane_cmp_iter_s1;
  wire [HB_NMEM-1:0] lane_log_hold;
  wire [HB_LS_COUNT_W-1:0] log_credit_free;
  wire log_credit_ret_p;

  // Outputs that no unit reads
  wire engine_unused = ^lane_cmp_valid_s1;

  hb_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .sched_seq_start_p(seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(seq_abort),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_lane_act(sched_lane_act),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .seq_win_rdata(seq_win_rdata),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle),
      .seq_busy(seq_busy),
      .seq_done_p(seq_done_p),
      .seq_aborted(seq_aborted),
      .seq_err_prog_p(seq_err_prog_p),
      .seq_progress(seq_progress),
      .seq_cur_elem(seq_cur_elem),
      .seq_bc_start(seq_bc_start),
      .seq_bc_tag(seq_bc_tag),
      .seq_bc_run(seq_bc_run),
      .seq_bc_abort(seq_bc_abort),
      .seq_bc_ops(seq_bc_ops),
      .seq_bc_nops(seq_bc_nops),
      .seq_bc_dir(seq_bc_dir),
      .seq_bc_order(seq_bc_order),
      .seq_bc_amode(seq_bc_amode),
      .seq_bc_bg(seq_bc_bg),
      .seq_bc_hammer(seq_bc_hammer),
      .seq_bc_iter(seq_bc_iter),
      .seq_bc_skip(seq_bc_skip),
      .seq_bc_elem(seq_bc_elem),
      .seq_bc_transparent(seq_bc_transparent),
      .seq_bc_log_en(seq_bc_log_en),
      .seq_bc_bira_en(seq_bc_bira_en),
      .seq_bc_pair(seq_bc_pair)
  );

  // One lane per memory
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < HB_NMEM; lane_index = lane_index + 1) begin : g_lane
      localparam integer AOFF = HB_MEM_AOFF[16*lane_index+:16];
      localparam integer DOFF = HB_MEM_DOFF[16*lane_index+:16];
      localparam integer AW = HB_MEM_AW[16*lane_index+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane_index+:16];
      localparam integer PORTS = HB_MEM_PORTS[16*lane_index+:16];
      localparam integer WAOFF = HB_MEM_WAOFF[16*lane_index+:16];

      // Write port. Only two-port memories have a slice of the write-address buses.
      wire [AW-1:0] lane_fn_waddr;
      wire [AW-1:0] lane_mem_waddr;

      if (PORTS == 2) begin : g_two_port
        assign lane_fn_waddr = fn_waddr[WAOFF+:AW];
        assign mem_waddr[WAOFF+:AW] = lane_mem_waddr;
      end else begin : g_one_port
        assign lane_fn_waddr = {AW{1'b0}};
        wire lane_waddr_unused = ^lane_mem_waddr;
      end

      hb_lane #(
          .LANE(lane_index)
      ) u_lane (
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
          .seq_bc_bg(seq_bc_bg),
          .seq_bc_hammer(seq_bc_hammer),
          .seq_bc_iter(seq_bc_iter),
          .seq_bc_skip(seq_bc_skip[lane_index]),
          .seq_bc_elem(seq_bc_elem),
          .seq_bc_transparent(seq_bc_transparent),
          .seq_bc_log_en(seq_bc_log_en),
          .seq_bc_bira_en(seq_bc_bira_en),
          .seq_bc_pair(seq_bc_pair),
          .sched_lane_act(sched_lane_act[lane_index]),
          .sched_bira_defer(sched_bira_defer),
          .sched_por_tm(sched_por_tm),
          .own_req(own_req[lane_index]),
          .own_gnt(own_gnt[lane_index]),
          .sched_clr_p(sched_clr_p),
          .sched_bira_clr_p(sched_bira_clr_p),
          .lane_tab_valid(fuse_tab_valid[SPARES*lane_index+:SPARES]),
          .lane_tab_target(fuse_tab_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .log_credit_free(log_credit_free),
          .log_credit_ret_p(log_credit_ret_p),
          .fn_ce(fn_ce[lane_index]),
          .fn_we(fn_we[lane_index]),
          .fn_addr(fn_addr[AOFF+:AW]),
          .fn_waddr(lane_fn_waddr),
          .fn_wdata(fn_wdata[DOFF+:DW]),
          .fn_bmask(fn_bmask[DOFF+:DW]),
          .fn_rdata(fn_rdata[DOFF+:DW]),
          .mem_ce(mem_ce[lane_index]),
          .mem_we(mem_we[lane_index]),
          .mem_addr(mem_addr[AOFF+:AW]),
          .mem_waddr(lane_mem_waddr),
          .mem_wdata(mem_wdata[DOFF+:DW]),
          .mem_bmask(mem_bmask[DOFF+:DW]),
          .mem_rdata(mem_rdata[DOFF+:DW]),
          .lane_tag(lane_tag[lane_index]),
          .lane_idle(lane_idle[lane_index]),
          .lane_window(lane_window[lane_index]),
          .lane_port_err_p(lane_port_err_p[lane_index]),
          .lane_fail(lane_fail[lane_index]),
          .lane_fail_count(lane_fail_count[HB_MS_COUNT_W*lane_index+:HB_MS_COUNT_W]),
          .lane_cmp_valid_s1(lane_cmp_valid_s1[lane_index]),
          .lane_cmp_fail_s1(lane_cmp_fail_s1[lane_index]),
          .lane_cmp_bits_s1(lane_cmp_bits_s1[DOFF+:DW]),
          .lane_cmp_addr_s1(lane_cmp_addr_s1[AOFF+:AW]),
          .lane_cmp_op_s1(lane_cmp_op_s1[HB_EL_NOPS_W*lane_index+:HB_EL_NOPS_W]),
          .lane_cmp_elem_s1(lane_cmp_elem_s1[HB_PROG_AW*lane_index+:HB_PROG_AW]),
          .lane_cmp_iter_s1(lane_cmp_iter_s1[16*lane_index+:16]),
          .lane_bira_busy(lane_bira_busy[lane_index]),
          .lane_bira_fail(lane_bira_fail[lane_index]),
          .lane_bira_defer(lane_bira_defer[lane_index]),
          .lane_bira_unrep(lane_bira_unrep[lane_index]),
          .lane_bira_new_valid(lane_bira_new_valid[SPARES*lane_index+:SPARES]),
          .lane_bira_new_target(
              lane_bira_new_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .lane_bira_store_valid(lane_bira_store_valid[STORE_V*lane_index+:STORE_V]),
          .lane_bira_store_row(
              lane_bira_store_row[STORE_V*HB_TARGET_W*lane_index+:STORE_V*HB_TARGET_W]),
          .lane_bira_store_bit(lane_bira_store_bit[STORE_V*7*lane_index+:STORE_V*7]),
          .lane_log_hold(lane_log_hold[lane_index]),
          .safe_check_p(safe_check_p),
          .safe_restore_p(safe_restore_p),
          .safe_check_mask(safe_check_mask[DW-1:0]),
          .lane_sig_valid(lane_sig_valid[lane_index]),
          .lane_sig_data(lane_sig_data[DOFF+:DW]),
          .lane_restore_done_p(lane_restore_done_p[lane_index]),
          .sched_spare_pass(sched_spare_pass),
          .sched_spare_clr_p(sched_spare_clr_p & sched_session[lane_index]),
          .lane_spare_tested(lane_spare_tested[SPARES*lane_index+:SPARES]),
          .lane_spare_count(lane_spare_count[2*SPARES*lane_index+:2*SPARES]),
          .lane_spare_more(lane_spare_more[SPARES*lane_index+:SPARES]),
          .lane_spare_pos(lane_spare_pos[2*SPARES*HB_TARGET_W*lane_index+:2*SPARES*HB_TARGET_W]),
          .lane_image1_valid(lane_image1_valid[SPARES*lane_index+:SPARES]),
          .lane_image1_target(
              lane_image1_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W]),
          .lane_image2_valid(lane_image2_valid[SPARES*lane_index+:SPARES]),
          .lane_image2_target(lane_image2_target[SPARES*HB_TARGET_W*lane_index+:SPARES*HB_TARGET_W])
      );
    end
  endgenerate

  // Port errors
  always @(posedge clk or negedge rst_n) begin : b_port_index
    integer port_index;
    if (!rst_n) begin
      port_err_any_s1 <= 1'b0;
      port_err_mem_s1 <= 5'd0;
    end else begin
      port_err_any_s1 <= |lane_port_err_p;
      if (|lane_port_err_p) begin
        for (port_index = HB_NMEM - 1; port_index >= 0; port_index = port_index - 1) begin
          if (lane_port_err_p[port_index]) port_err_mem_s1 <= port_index[4:0];
        end
      end
    end
  end

  hb_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .sched_log_en(sched_log_en),
      .sched_lane_act(sched_lane_act),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .lane_cmp_op_s1(lane_cmp_op_s1),
      .lane_cmp_elem_s1(lane_cmp_elem_s1),
      .lane_cmp_iter_s1(lane_cmp_iter_s1),
      .lane_log_hold(lane_log_hold),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .log_win_rdata(log_win_rdata),
      .log_status(log_status),
      .log_wait(log_wait),
      .log_err_p(log_err_p),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p)
  );

endmodule

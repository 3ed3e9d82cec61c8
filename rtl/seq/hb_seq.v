// March sequencer. It fetches each element from the built-in ROM or the program store,
// checks it, broadcasts it to every lane and waits at a registered barrier until every
// lane has issued it. The next element is fetched and checked while the current one runs,
// so an element boundary costs only the barrier latency.
module hb_seq (
    clk,
    rst_n,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    seq_win_rdata,
    lane_tag,
    lane_idle,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_progress,
    seq_cur_elem,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_bc_abort,
    seq_bc_ops,
    seq_bc_pair,
    seq_bc_nops,
    seq_bc_dir,
    seq_bc_order,
    seq_bc_amode,
    seq_bc_bg,
    seq_bc_hammer,
    seq_bc_iter,
    seq_bc_skip,
    seq_bc_elem,
    seq_bc_transparent,
    seq_bc_log_en,
    seq_bc_bira_en
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_seq_start_p;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_abort;
  input wire sched_seq_transparent;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  output wire [31:0] seq_win_rdata;
  input wire [HB_NMEM-1:0] lane_tag;
  input wire [HB_NMEM-1:0] lane_idle;
  output wire seq_busy;
  output wire seq_done_p;
  output wire seq_aborted;
  output wire seq_err_prog_p;
  output wire seq_progress;
  output wire [HB_PROG_AW-1:0] seq_cur_elem;
  output wire seq_bc_start;
  output wire seq_bc_tag;
  output wire seq_bc_run;
  output wire seq_bc_abort;
  output wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  output wire [HB_PAIR_W-1:0] seq_bc_pair;
  output wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  output wire seq_bc_dir;
  output wire seq_bc_order;
  output wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  output wire [HB_EL_BG_W-1:0] seq_bc_bg;
  output wire [15:0] seq_bc_hammer;
  output wire [15:0] seq_bc_iter;
  output wire [HB_NMEM-1:0] seq_bc_skip;
  output wire [HB_PROG_AW-1:0] seq_bc_elem;
  output wire seq_bc_transparent;
  output wire seq_bc_log_en;
  output wire seq_bc_bira_en;


  // Own fields and codes
  localparam [1:0] SEQ_ST_IDLE = 2'd0;
  localparam [1:0] SEQ_ST_RUN = 2'd1;
  localparam [1:0] SEQ_ST_PAUSE = 2'd2;
  localparam [1:0] SEQ_ST_DRAIN = 2'd3;

  localparam [1:0] SEQ_BOUND_NONE = 2'd0;
  localparam [1:0] SEQ_BOUND_ROWS = 2'd1;
  localparam [1:0] SEQ_BOUND_WBG = 2'd2;

  localparam integer SEQ_CNT_W = 16;
  localparam integer SEQ_MEM_FIELD_W = 16;
  localparam [HB_PARAM_W-1:0] SEQ_PAUSE_LAST = 1;
  localparam [SEQ_CNT_W-1:0] SEQ_ITER_ONE = 1;
  localparam integer SEQ_KIND_W = 2;
  localparam integer SEQ_WORD_W = 32;
  localparam integer SEQ_BYTE_W = 8;
  localparam integer SEQ_HALF_BIT = 2;
  localparam integer SEQ_ELEM_LSB = 3;
  localparam integer SEQ_PROG_TOP_LSB = SEQ_ELEM_LSB + HB_PROG_AW;
  localparam integer SEQ_PARAM_TOP_LSB = SEQ_HALF_BIT + HB_PARAM_AW;
  localparam [HB_PROG_AW-1:0] SEQ_LAST_ELEM = {HB_PROG_AW{1'b1}};
  localparam [HB_PARAM_DEPTH*HB_PARAM_W-1:0] SEQ_PARAM_RESET = {
    {(HB_PARAM_DEPTH - 3) * HB_PARAM_W{1'b0}}, 32'd1024, 32'd16, 32'd0
  };

  genvar mem_index;

  // Window decode
  wire seq_win_prog = acc_win_addr[HB_REG_AW-1:SEQ_PROG_TOP_LSB] ==
      HB_REG_PROG[HB_REG_AW-1:SEQ_PROG_TOP_LSB];
  wire seq_win_param = acc_win_addr[HB_REG_AW-1:SEQ_PARAM_TOP_LSB] ==
      HB_REG_PARAM[HB_REG_AW-1:SEQ_PARAM_TOP_LSB];
  wire [HB_PROG_AW-1:0] seq_win_elem = acc_win_addr[SEQ_PROG_TOP_LSB-1:SEQ_ELEM_LSB];
  wire seq_win_half = acc_win_addr[SEQ_HALF_BIT];
  wire [HB_PARAM_AW-1:0] seq_win_entry = acc_win_addr[SEQ_PARAM_TOP_LSB-1:SEQ_HALF_BIT];
  wire [SEQ_WORD_W-1:0] seq_win_bytes = {
    {SEQ_BYTE_W{acc_win_strb[3]}},
    {SEQ_BYTE_W{acc_win_strb[2]}},
    {SEQ_BYTE_W{acc_win_strb[1]}},
    {SEQ_BYTE_W{acc_win_strb[0]}}
  };

  // Word-aligned accesses only, so the two byte-offset bits carry nothing
  wire seq_win_unused = ^acc_win_addr[SEQ_HALF_BIT-1:0];

  // Program store
  reg [HB_PROG_DEPTH-1:0] seq_store_written;
  wire seq_store_we = acc_win_wr & seq_win_prog;
  reg [HB_EL_W-1:0] seq_store_wdata;
  reg [HB_EL_W-1:0] seq_store_wmask;
  wire seq_store_rd = acc_win_rd & seq_win_prog;
  wire [HB_EL_W-1:0] seq_store_win_rdata;
  wire [HB_EL_W-1:0] seq_store_fetch_rdata;

  // Parameter table, entry 0 stays zero
  reg [HB_PARAM_DEPTH*HB_PARAM_W-1:0] seq_param_q;
  wire seq_param_we = acc_win_wr & seq_win_param;

  // Window read stage
  reg seq_win_prog_s1;
  reg seq_win_param_s1;
  reg seq_win_half_s1;
  reg seq_win_written_s1;
  reg [HB_PARAM_W-1:0] seq_win_param_data_s1;

  // Run control
  reg [1:0] seq_state_q;
  reg seq_first_q;
  reg seq_abort_seen_q;
  reg seq_err_q;
  reg seq_done_q;
  reg seq_err_done_q;
  reg seq_aborted_q;
  reg [HB_PROG_AW-1:0] seq_cur_elem_q;
  reg [HB_PARAM_W-1:0] seq_pause_q;

  // Fetch
  wire seq_user = sched_seq_alg == HB_ALG_USER;
  wire seq_start = sched_seq_start_p & ~seq_busy;
  reg seq_fetch_go_q;
  reg [HB_PROG_AW-1:0] seq_fetch_addr_q;
  wire seq_fetch_req = seq_start | seq_fetch_go_q;
  wire [HB_PROG_AW-1:0] seq_start_index = seq_user ? sched_seq_ustart : {HB_PROG_AW{1'b0}};
  wire [HB_PROG_AW-1:0] seq_fetch_index = seq_start ? seq_start_index : seq_fetch_addr_q;
  wire [HB_EL_W-1:0] seq_rom_elem;

  // Fetched element
  reg seq_fetch_valid_s1;
  reg seq_fetch_user_s1;
  reg seq_fetch_written_s1;
  reg [HB_PROG_AW-1:0] seq_fetch_index_s1;
  reg [HB_EL_W-1:0] seq_rom_elem_s1;
  wire [HB_EL_W-1:0] seq_elem_s1;

  // Checked element
  reg seq_el_valid_s2;
  reg seq_el_bad_s2;
  reg [HB_PROG_AW-1:0] seq_el_index_s2;
  reg [HB_PROG_AW-1:0] seq_el_next_s2;
  reg [HB_EL_OPS_W-1:0] seq_el_ops_s2;
  reg [HB_PAIR_W-1:0] seq_el_pair_s2;
  reg [HB_EL_NOPS_W-1:0] seq_el_nops_s2;
  reg seq_el_dir_s2;
  reg seq_el_order_s2;
  reg [HB_EL_AMODE_W-1:0] seq_el_amode_s2;
  reg [HB_EL_BG_W-1:0] seq_el_bg_s2;
  reg seq_el_end_s2;
  reg seq_el_isel_s2;
  reg seq_el_loop_s2;
  reg seq_el_lvl_s2;
  reg [HB_EL_LSTART_W-1:0] seq_el_lstart_s2;
  reg [1:0] seq_el_kind_s2;
  reg [SEQ_CNT_W-1:0] seq_el_count_s2;
  reg seq_el_pause_on_s2;
  reg [HB_PARAM_W-1:0] seq_el_pause_s2;
  reg [SEQ_CNT_W-1:0] seq_el_hammer_s2;

  // Check stage
  reg seq_chk_pair_any;
  reg [SEQ_CNT_W-1:0] seq_chk_count;
  reg [SEQ_CNT_W-1:0] seq_chk_hammer;
  reg [HB_PARAM_W-1:0] seq_chk_pause;
  wire seq_chk_parity_bad = ^seq_elem_s1;
  wire [HB_EL_NOPS_W-1:0] seq_chk_nops = seq_elem_s1[HB_EL_NOPS_LSB+:HB_EL_NOPS_W];
  wire [HB_EL_AMODE_W-1:0] seq_chk_amode = seq_elem_s1[HB_EL_AMODE_LSB+:HB_EL_AMODE_W];
  wire [HB_EL_BG_W-1:0] seq_chk_bg = seq_elem_s1[HB_EL_BG_LSB+:HB_EL_BG_W];
  wire seq_chk_end = seq_elem_s1[HB_EL_END_BIT];
  wire seq_chk_loop = seq_elem_s1[HB_EL_LOOP_BIT];
  wire [HB_EL_LSTART_W-1:0] seq_chk_lstart = seq_elem_s1[HB_EL_LSTART_LSB+:HB_EL_LSTART_W];
  wire [HB_EL_LCOUNT_W-1:0] seq_chk_lcount = seq_elem_s1[HB_EL_LCOUNT_LSB+:HB_EL_LCOUNT_W];
  wire [HB_EL_PAUSE_W-1:0] seq_chk_pause_sel = seq_elem_s1[HB_EL_PAUSE_LSB+:HB_EL_PAUSE_W];
  wire [HB_EL_HAMMER_W-1:0] seq_chk_hammer_sel = seq_elem_s1[HB_EL_HAMMER_LSB+:HB_EL_HAMMER_W];
  wire seq_chk_npsf = (seq_chk_bg == HB_BG_NPSF_A) | (seq_chk_bg == HB_BG_NPSF_B);
  wire seq_chk_bad = seq_chk_parity_bad | (seq_chk_pair_any & seq_chk_npsf) |
      (seq_chk_amode == HB_AMODE_RSVD) | (seq_chk_bg > HB_BG_LAST) |
      (seq_elem_s1[HB_EL_PROW_LSB+:HB_EL_PROW_W] == HB_PROW_RSVD) |
      (|seq_elem_s1[HB_EL_RSVD_LSB+:HB_EL_RSVD_W]) |
      (seq_chk_loop & (seq_chk_lstart > seq_fetch_index_s1)) |
      ((seq_fetch_index_s1 == SEQ_LAST_ELEM) & ~seq_chk_end);

  // Lane reductions
  wire [SEQ_CNT_W-1:0] seq_rows_max_s2;
  wire [SEQ_CNT_W-1:0] seq_wbg_max_s2;
  wire seq_bar_all_s2;
  wire seq_bar_tag_s2;
  wire seq_idle_all_s2;

  // Loops
  reg [SEQ_CNT_W-1:0] seq_iter_outer_q;
  reg [SEQ_CNT_W-1:0] seq_iter_inner_q;
  reg [SEQ_CNT_W-1:0] seq_iter_outer_next_q;
  reg [SEQ_CNT_W-1:0] seq_iter_inner_next_q;
  reg [1:0] seq_kind_outer_q;
  reg [1:0] seq_kind_inner_q;
  wire [HB_NMEM-1:0] seq_skip_d;

  // Broadcast bundle
  reg seq_bc_start_q;
  reg seq_bc_tag_q;
  reg seq_bc_run_q;
  reg seq_bc_abort_q;
  reg [HB_EL_OPS_W-1:0] seq_bc_ops_q;
  reg [HB_PAIR_W-1:0] seq_bc_pair_q;
  reg [HB_EL_NOPS_W-1:0] seq_bc_nops_q;
  reg seq_bc_dir_q;
  reg seq_bc_order_q;
  reg [HB_EL_AMODE_W-1:0] seq_bc_amode_q;
  reg [HB_EL_BG_W-1:0] seq_bc_bg_q;
  reg [SEQ_CNT_W-1:0] seq_bc_hammer_q;
  reg [SEQ_CNT_W-1:0] seq_bc_iter_q;
  reg [HB_NMEM-1:0] seq_bc_skip_q;
  reg [HB_PROG_AW-1:0] seq_bc_elem_q;
  reg seq_bc_transparent_q;
  reg seq_bc_log_en_q;
  reg seq_bc_bira_en_q;

  // The first write of an element also clears its other half, so an element that was
  // never written reads as zero although the array itself has no reset.
  always @(*) begin
    if (seq_store_written[seq_win_elem]) begin
      seq_store_wdata = {acc_win_wdata, acc_win_wdata};
      seq_store_wmask = seq_win_half ? {seq_win_bytes, {SEQ_WORD_W{1'b0}}} :
          {{SEQ_WORD_W{1'b0}}, seq_win_bytes};
    end else begin
      seq_store_wdata = seq_win_half ? {acc_win_wdata & seq_win_bytes, {SEQ_WORD_W{1'b0}}} :
          {{SEQ_WORD_W{1'b0}}, acc_win_wdata & seq_win_bytes};
      seq_store_wmask = {HB_EL_W{1'b1}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_store_written <= {HB_PROG_DEPTH{1'b0}};
    end else if (seq_store_we) begin
      seq_store_written[seq_win_elem] <= 1'b1;
    end
  end

  hb_ram_flop #(
      .WIDTH(HB_EL_W),
      .DEPTH(HB_PROG_DEPTH),
      .AW   (HB_PROG_AW)
  ) u_store (
      .clk(clk),
      .ram_we(seq_store_we),
      .ram_waddr(seq_win_elem),
      .ram_wdata(seq_store_wdata),
      .ram_wmask(seq_store_wmask),
      .ram_re_a(seq_store_rd),
      .ram_raddr_a(seq_win_elem),
      .ram_rdata_a(seq_store_win_rdata),
      .ram_re_b(seq_fetch_req),
      .ram_raddr_b(seq_fetch_index),
      .ram_rdata_b(seq_store_fetch_rdata)
  );

  // Parameter writes
  always @(posedge clk or negedge rst_n) begin : param_write
    integer entry_index;
    if (!rst_n) begin
      seq_param_q <= SEQ_PARAM_RESET;
    end else if (seq_param_we) begin
      for (entry_index = 1; entry_index < HB_PARAM_DEPTH; entry_index = entry_index + 1) begin
        if (seq_win_entry == entry_index[HB_PARAM_AW-1:0]) begin
          seq_param_q[entry_index*HB_PARAM_W+:HB_PARAM_W] <=
              (seq_param_q[entry_index*HB_PARAM_W+:HB_PARAM_W] & ~seq_win_bytes) |
              (acc_win_wdata & seq_win_bytes);
        end
      end
    end
  end

  // Window reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_win_prog_s1 <= 1'b0;
      seq_win_param_s1 <= 1'b0;
      seq_win_half_s1 <= 1'b0;
      seq_win_written_s1 <= 1'b0;
      seq_win_param_data_s1 <= {HB_PARAM_W{1'b0}};
    end else begin
      seq_win_prog_s1  <= seq_store_rd;
      seq_win_param_s1 <= acc_win_rd & seq_win_param;
      if (acc_win_rd) begin
        seq_win_half_s1 <= seq_win_half;
        seq_win_written_s1 <= seq_store_written[seq_win_elem];
        seq_win_param_data_s1 <= seq_param_q[seq_win_entry*HB_PARAM_W+:HB_PARAM_W];
      end
    end
  end

  assign seq_win_rdata = (seq_win_prog_s1 & seq_win_written_s1) ?
      (seq_win_half_s1 ? seq_store_win_rdata[HB_EL_W-1:SEQ_WORD_W] :
                         seq_store_win_rdata[SEQ_WORD_W-1:0]) :
      seq_win_param_s1 ? seq_win_param_data_s1 : {SEQ_WORD_W{1'b0}};

  // Built-in ROM
  hb_seq_rom u_rom (
      .rom_alg  (sched_seq_alg),
      .rom_index(seq_fetch_index),
      .rom_elem (seq_rom_elem)
  );

  // Fetch stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fetch_valid_s1 <= 1'b0;
      seq_fetch_user_s1 <= 1'b0;
      seq_fetch_written_s1 <= 1'b0;
      seq_fetch_index_s1 <= {HB_PROG_AW{1'b0}};
      seq_rom_elem_s1 <= {HB_EL_W{1'b0}};
    end else begin
      seq_fetch_valid_s1 <= seq_fetch_req;
      if (seq_fetch_req) begin
        seq_fetch_user_s1 <= seq_user;
        seq_fetch_written_s1 <= seq_store_written[seq_fetch_index];
        seq_fetch_index_s1 <= seq_fetch_index;
        seq_rom_elem_s1 <= seq_rom_elem;
      end
    end
  end

  assign seq_elem_s1 = !seq_fetch_user_s1 ? seq_rom_elem_s1 :
      seq_fetch_written_s1 ? seq_store_fetch_rdata : {HB_EL_W{1'b0}};

  // Element check and parameter look-up
  always @(*) begin : element_check
    integer op_index;
    seq_chk_pair_any = 1'b0;
    for (op_index = 0; op_index < HB_MAX_OPS; op_index = op_index + 1) begin
      if ((op_index <= seq_chk_nops) && (seq_elem_s1[op_index*HB_OP_W+1+:SEQ_KIND_W] == HB_OPK_PAIR)) begin
        seq_chk_pair_any = 1'b1;
      end
    end
    seq_chk_pause  = seq_param_q[seq_chk_pause_sel*HB_PARAM_W+:HB_PARAM_W];
    seq_chk_hammer = seq_param_q[seq_chk_hammer_sel*HB_PARAM_W+:SEQ_CNT_W];
    if (seq_chk_hammer == {SEQ_CNT_W{1'b0}}) seq_chk_hammer = {{(SEQ_CNT_W - 1) {1'b0}}, 1'b1};
    seq_chk_count = seq_param_q[seq_chk_lcount*HB_PARAM_W+:SEQ_CNT_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_el_bad_s2 <= 1'b0;
      seq_el_index_s2 <= {HB_PROG_AW{1'b0}};
      seq_el_next_s2 <= {HB_PROG_AW{1'b0}};
      seq_el_ops_s2 <= {HB_EL_OPS_W{1'b0}};
      seq_el_pair_s2 <= {HB_PAIR_W{1'b0}};
      seq_el_nops_s2 <= {HB_EL_NOPS_W{1'b0}};
      seq_el_dir_s2 <= 1'b0;
      seq_el_order_s2 <= 1'b0;
      seq_el_amode_s2 <= HB_AMODE_ALL;
      seq_el_bg_s2 <= HB_BG_SOLID;
      seq_el_end_s2 <= 1'b0;
      seq_el_isel_s2 <= 1'b0;
      seq_el_loop_s2 <= 1'b0;
      seq_el_lvl_s2 <= 1'b0;
      seq_el_lstart_s2 <= {HB_EL_LSTART_W{1'b0}};
      seq_el_kind_s2 <= SEQ_BOUND_NONE;
      seq_el_count_s2 <= {SEQ_CNT_W{1'b0}};
      seq_el_pause_on_s2 <= 1'b0;
      seq_el_pause_s2 <= {HB_PARAM_W{1'b0}};
      seq_el_hammer_s2 <= {SEQ_CNT_W{1'b0}};
    end else if (seq_fetch_valid_s1) begin
      seq_el_bad_s2 <= seq_chk_bad;
      seq_el_index_s2 <= seq_fetch_index_s1;
      seq_el_next_s2 <= seq_fetch_index_s1 + 1'b1;
      seq_el_ops_s2 <= seq_elem_s1[HB_EL_OPS_LSB+:HB_EL_OPS_W];
      // SPOL, PPOL, PCOL and PROW lie next to each other in broadcast order
      seq_el_pair_s2 <= seq_elem_s1[HB_EL_PROW_LSB+:HB_PAIR_W];
      seq_el_nops_s2 <= seq_chk_nops;
      seq_el_dir_s2 <= seq_elem_s1[HB_EL_DIR_BIT];
      seq_el_order_s2 <= seq_elem_s1[HB_EL_ORDER_BIT];
      seq_el_amode_s2 <= seq_chk_amode;
      seq_el_bg_s2 <= seq_chk_bg;
      seq_el_end_s2 <= seq_chk_end;
      seq_el_isel_s2 <= seq_elem_s1[HB_EL_ISEL_BIT];
      seq_el_loop_s2 <= seq_chk_loop;
      seq_el_lvl_s2 <= seq_elem_s1[HB_EL_LVL_BIT];
      seq_el_lstart_s2 <= seq_chk_lstart;
      seq_el_kind_s2 <= (seq_chk_lcount == HB_LCOUNT_ROWS) ? SEQ_BOUND_ROWS :
          (seq_chk_lcount == HB_LCOUNT_WBG) ? SEQ_BOUND_WBG : SEQ_BOUND_NONE;
      seq_el_count_s2 <= seq_chk_count;
      seq_el_pause_on_s2 <= seq_chk_pause != {HB_PARAM_W{1'b0}};
      seq_el_pause_s2 <= seq_chk_pause;
      seq_el_hammer_s2 <= seq_chk_hammer;
    end
  end

  // Session bounds, barrier and idle over the lanes
  hb_seq_lanes u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .sched_lane_act(sched_lane_act),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle),
      .seq_bc_tag_q(seq_bc_tag_q),
      .seq_rows_max_s2(seq_rows_max_s2),
      .seq_wbg_max_s2(seq_wbg_max_s2),
      .seq_bar_all_s2(seq_bar_all_s2),
      .seq_bar_tag_s2(seq_bar_tag_s2),
      .seq_idle_all_s2(seq_idle_all_s2)
  );

  wire seq_barrier = seq_bar_all_s2 & (seq_bar_tag_s2 == seq_bc_tag_q);
  wire seq_prev_done = seq_first_q | seq_barrier;
  wire seq_drained = seq_prev_done & seq_idle_all_s2;

  // Next element and loop counters
  wire [SEQ_CNT_W-1:0] seq_iter_sel = seq_el_isel_s2 ? seq_iter_inner_q : seq_iter_outer_q;
  wire [SEQ_CNT_W-1:0] seq_iter_own_next = seq_el_lvl_s2 ? seq_iter_inner_next_q :
      seq_iter_outer_next_q;
  wire [SEQ_CNT_W-1:0] seq_count_sel = (seq_el_kind_s2 == SEQ_BOUND_ROWS) ? seq_rows_max_s2 :
      (seq_el_kind_s2 == SEQ_BOUND_WBG) ? seq_wbg_max_s2 : seq_el_count_s2;
  wire seq_loop_again = seq_el_loop_s2 & (seq_iter_own_next < seq_count_sel);
  wire seq_prog_end = seq_el_end_s2 & ~seq_loop_again;
  wire [HB_PROG_AW-1:0] seq_next_index = seq_loop_again ? seq_el_lstart_s2 : seq_el_next_s2;

  // A lane skips the element when either running loop has passed that memory's own bound,
  // whichever loop ISEL names. Inputs are registers only and the compares are against
  // constants, so the mask settles well ahead of the issue edge.
  generate
    for (mem_index = 0; mem_index < HB_NMEM; mem_index = mem_index + 1) begin : g_skip
      localparam [SEQ_CNT_W-1:0] ROWS_OWN = HB_MEM_ROWS[SEQ_MEM_FIELD_W*mem_index+:SEQ_MEM_FIELD_W];
      localparam [SEQ_CNT_W-1:0] WBG_OWN = HB_MEM_WBG[SEQ_MEM_FIELD_W*mem_index+:SEQ_MEM_FIELD_W];
      wire seq_outer_past = ((seq_kind_outer_q == SEQ_BOUND_ROWS) && (seq_iter_outer_q >= ROWS_OWN)) ||
          ((seq_kind_outer_q == SEQ_BOUND_WBG) && (seq_iter_outer_q >= WBG_OWN));
      wire seq_inner_past = ((seq_kind_inner_q == SEQ_BOUND_ROWS) && (seq_iter_inner_q >= ROWS_OWN)) ||
          ((seq_kind_inner_q == SEQ_BOUND_WBG) && (seq_iter_inner_q >= WBG_OWN));
      assign seq_skip_d[mem_index] = seq_outer_past || seq_inner_past;
    end
  endgenerate

  // Issue decision
  wire seq_run_ok = (seq_state_q == SEQ_ST_RUN) & ~sched_seq_abort & seq_el_valid_s2;
  wire seq_prog_err = seq_run_ok & seq_el_bad_s2;
  wire seq_ready = seq_run_ok & ~seq_el_bad_s2 & seq_prev_done;
  wire seq_pause_begin = seq_ready & seq_el_pause_on_s2 & seq_idle_all_s2;
  wire seq_pause_end = (seq_state_q == SEQ_ST_PAUSE) & ~sched_seq_abort & (seq_pause_q == SEQ_PAUSE_LAST);
  wire seq_issue = (seq_ready & ~seq_el_pause_on_s2) | seq_pause_end;
  wire seq_finish = (seq_state_q == SEQ_ST_DRAIN) & seq_drained;

  // Run state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_ST_IDLE;
      seq_first_q <= 1'b0;
      seq_abort_seen_q <= 1'b0;
      seq_err_q <= 1'b0;
      seq_done_q <= 1'b0;
      seq_err_done_q <= 1'b0;
      seq_aborted_q <= 1'b0;
      seq_cur_elem_q <= {HB_PROG_AW{1'b0}};
      seq_pause_q <= {HB_PARAM_W{1'b0}};
      seq_el_valid_s2 <= 1'b0;
      seq_fetch_go_q <= 1'b0;
      seq_fetch_addr_q <= {HB_PROG_AW{1'b0}};
    end else begin
      seq_done_q <= 1'b0;
      seq_err_done_q <= 1'b0;
      seq_fetch_go_q <= 1'b0;

      if (seq_issue) begin
        seq_el_valid_s2 <= 1'b0;
      end else if (seq_fetch_valid_s1 && (seq_state_q == SEQ_ST_RUN)) begin
        seq_el_valid_s2 <= 1'b1;
      end

      case (seq_state_q)
        SEQ_ST_IDLE: begin
          seq_el_valid_s2 <= 1'b0;
          if (seq_start) begin
            seq_state_q <= SEQ_ST_RUN;
            seq_first_q <= 1'b1;
            seq_abort_seen_q <= 1'b0;
            seq_err_q <= 1'b0;
            seq_aborted_q <= 1'b0;
            seq_cur_elem_q <= seq_start_index;
          end
        end

        SEQ_ST_RUN: begin
          if (sched_seq_abort) begin
            seq_state_q <= SEQ_ST_DRAIN;
            seq_abort_seen_q <= 1'b1;
          end else if (seq_prog_err) begin
            seq_state_q <= SEQ_ST_DRAIN;
            seq_err_q <= 1'b1;
            seq_cur_elem_q <= seq_el_index_s2;
          end else if (seq_pause_begin) begin
            seq_state_q <= SEQ_ST_PAUSE;
            seq_pause_q <= seq_el_pause_s2;
          end
        end

        SEQ_ST_PAUSE: begin
          if (sched_seq_abort) begin
            seq_state_q <= SEQ_ST_DRAIN;
            seq_abort_seen_q <= 1'b1;
          end else if (!seq_pause_end) begin
            seq_pause_q <= seq_pause_q - 1'b1;
          end
        end

        default: begin
          if (sched_seq_abort) seq_abort_seen_q <= 1'b1;
          if (seq_finish) begin
            seq_state_q <= SEQ_ST_IDLE;
            seq_done_q <= 1'b1;
            seq_err_done_q <= seq_err_q;
            seq_aborted_q <= seq_abort_seen_q | sched_seq_abort;
          end
        end
      endcase

      if (seq_issue) begin
        seq_state_q <= seq_prog_end ? SEQ_ST_DRAIN : SEQ_ST_RUN;
        seq_first_q <= 1'b0;
        seq_cur_elem_q <= seq_el_index_s2;
        seq_fetch_go_q <= ~seq_prog_end;
        seq_fetch_addr_q <= seq_next_index;
      end
    end
  end

  // Loop counters. Each keeps its successor in a register of its own, so the loop test
  // at issue is one compare with no adder in front of it. The bound kind of a level is
  // set only while its loop repeats and clears when the loop falls through.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_iter_outer_q <= {SEQ_CNT_W{1'b0}};
      seq_iter_inner_q <= {SEQ_CNT_W{1'b0}};
      seq_iter_outer_next_q <= SEQ_ITER_ONE;
      seq_iter_inner_next_q <= SEQ_ITER_ONE;
      seq_kind_outer_q <= SEQ_BOUND_NONE;
      seq_kind_inner_q <= SEQ_BOUND_NONE;
    end else if (seq_start) begin
      seq_iter_outer_q <= {SEQ_CNT_W{1'b0}};
      seq_iter_inner_q <= {SEQ_CNT_W{1'b0}};
      seq_iter_outer_next_q <= SEQ_ITER_ONE;
      seq_iter_inner_next_q <= SEQ_ITER_ONE;
      seq_kind_outer_q <= SEQ_BOUND_NONE;
      seq_kind_inner_q <= SEQ_BOUND_NONE;
    end else if (seq_issue && seq_el_loop_s2) begin
      if (seq_el_lvl_s2) begin
        seq_iter_inner_q <= seq_loop_again ? seq_iter_inner_next_q : {SEQ_CNT_W{1'b0}};
        seq_iter_inner_next_q <= seq_loop_again ? seq_iter_inner_next_q + 1'b1 : SEQ_ITER_ONE;
        seq_kind_inner_q <= seq_loop_again ? seq_el_kind_s2 : SEQ_BOUND_NONE;
      end else begin
        seq_iter_outer_q <= seq_loop_again ? seq_iter_outer_next_q : {SEQ_CNT_W{1'b0}};
        seq_iter_outer_next_q <= seq_loop_again ? seq_iter_outer_next_q + 1'b1 : SEQ_ITER_ONE;
        seq_kind_outer_q <= seq_loop_again ? seq_el_kind_s2 : SEQ_BOUND_NONE;
      end
    end
  end

  // Broadcast registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bc_start_q <= 1'b0;
      seq_bc_tag_q <= 1'b0;
      seq_bc_run_q <= 1'b0;
      seq_bc_abort_q <= 1'b0;
      seq_bc_ops_q <= {HB_EL_OPS_W{1'b0}};
      seq_bc_pair_q <= {HB_PAIR_W{1'b0}};
      seq_bc_nops_q <= {HB_EL_NOPS_W{1'b0}};
      seq_bc_dir_q <= 1'b0;
      seq_bc_order_q <= 1'b0;
      seq_bc_amode_q <= HB_AMODE_ALL;
      seq_bc_bg_q <= HB_BG_SOLID;
      seq_bc_hammer_q <= {SEQ_CNT_W{1'b0}};
      seq_bc_iter_q <= {SEQ_CNT_W{1'b0}};
      seq_bc_skip_q <= {HB_NMEM{1'b0}};
      seq_bc_elem_q <= {HB_PROG_AW{1'b0}};
      seq_bc_transparent_q <= 1'b0;
      seq_bc_log_en_q <= 1'b0;
      seq_bc_bira_en_q <= 1'b0;
    end else begin
      seq_bc_start_q <= seq_issue;

      // The transparent flag follows the client while the sequencer is idle, because the
      // in-field self-check and restore run with the sequencer stopped.
      if (!seq_busy) seq_bc_transparent_q <= sched_seq_transparent;

      // The log and analysis enables hold only from the start to the end of a run. The
      // in-field self-check and restore drive the lanes with the sequencer idle, and a lane
      // analysis left on would count their reads.
      if (seq_start) begin
        seq_bc_log_en_q  <= sched_log_en;
        seq_bc_bira_en_q <= sched_bira_en;
      end else if (seq_finish) begin
        seq_bc_log_en_q  <= 1'b0;
        seq_bc_bira_en_q <= 1'b0;
      end

      if (seq_issue) begin
        seq_bc_tag_q <= ~seq_bc_tag_q;
        seq_bc_run_q <= 1'b1;
        seq_bc_ops_q <= seq_el_ops_s2;
        seq_bc_pair_q <= seq_el_pair_s2;
        seq_bc_nops_q <= seq_el_nops_s2;
        seq_bc_dir_q <= seq_el_dir_s2;
        seq_bc_order_q <= seq_el_order_s2;
        seq_bc_amode_q <= seq_el_amode_s2;
        seq_bc_bg_q <= seq_el_bg_s2;
        seq_bc_hammer_q <= seq_el_hammer_s2;
        seq_bc_iter_q <= seq_iter_sel;
        seq_bc_skip_q <= seq_skip_d;
        seq_bc_elem_q <= seq_el_index_s2;
      end

      if (seq_state_q != SEQ_ST_IDLE && sched_seq_abort) seq_bc_abort_q <= 1'b1;

      if (seq_finish) begin
        seq_bc_run_q   <= 1'b0;
        seq_bc_abort_q <= 1'b0;
      end
    end
  end

  // Outputs
  assign seq_busy = (seq_state_q != SEQ_ST_IDLE) | seq_done_q;
  assign seq_done_p = seq_done_q;
  assign seq_aborted = seq_aborted_q;
  assign seq_err_prog_p = seq_err_done_q;
  assign seq_progress = ~seq_idle_all_s2 | (seq_state_q == SEQ_ST_PAUSE);
  assign seq_cur_elem = seq_cur_elem_q;

  assign seq_bc_start = seq_bc_start_q;
  assign seq_bc_tag = seq_bc_tag_q;
  assign seq_bc_run = seq_bc_run_q;
  assign seq_bc_abort = seq_bc_abort_q;
  assign seq_bc_ops = seq_bc_ops_q;
  assign seq_bc_pair = seq_bc_pair_q;
  assign seq_bc_nops = seq_bc_nops_q;
  assign seq_bc_dir = seq_bc_dir_q;
  assign seq_bc_order = seq_bc_order_q;
  assign seq_bc_amode = seq_bc_amode_q;
  assign seq_bc_bg = seq_bc_bg_q;
  assign seq_bc_hammer = seq_bc_hammer_q;
  assign seq_bc_iter = seq_bc_iter_q;
  assign seq_bc_skip = seq_bc_skip_q;
  assign seq_bc_elem = seq_bc_elem_q;
  assign seq_bc_transparent = seq_bc_transparent_q;
  assign seq_bc_log_en = seq_bc_log_en_q;
  assign seq_bc_bira_en = seq_bc_bira_en_q;

endmodule

// Formal harness of the early release: hb_safe, hb_seq and the lane of one memory
module fv_release (
    clk,
    rst_n,
    acc_safe_ctrl,
    acc_safe_period,
    acc_safe_mask,
    acc_safe_gnt_to,
    sched_safe_grant_p,
    own_gnt,
    mem_rdata,
    fn_ce,
    fn_we
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer AW = HB_MEM_AW[15:0];
  localparam integer DW = HB_MEM_WIDTH[15:0];
  localparam integer DEPTH = HB_MEM_DEPTH[15:0];
  localparam integer SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam integer STORE = 2 * HB_SPARE_ROWS * HB_SPARE_COLS;
  localparam integer STORE_V = (STORE > 0) ? STORE : 1;

  input wire clk;
  input wire rst_n;
  input wire [31:0] acc_safe_ctrl;
  input wire [31:0] acc_safe_period;
  input wire [0:0] acc_safe_mask;
  input wire [15:0] acc_safe_gnt_to;
  input wire sched_safe_grant_p;
  input wire [0:0] own_gnt;
  input wire [DW-1:0] mem_rdata;
  input wire fn_ce;
  input wire fn_we;

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // The scheduler's part: it grants a raised claim once while the sequencer is idle, and
  // while the manager holds the engine it passes on its memory and transparent March C-
  wire safe_claim;
  wire [0:0] safe_lane_act;
  wire safe_seq_start_p;
  wire safe_seq_abort;
  wire safe_check_p;
  wire safe_restore_p;
  wire [HB_MISR_W-1:0] safe_check_mask;
  wire [0:0] safe_req;
  wire seq_busy;
  wire seq_done_p;

  reg fv_held_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_held_q <= 1'b0;
    else if (sched_safe_grant_p) fv_held_q <= 1'b1;
    else if (!safe_claim) fv_held_q <= 1'b0;
  end

  always @(*) begin
    if (sched_safe_grant_p) assume (safe_claim && !fv_held_q && !seq_busy);
    assume (acc_safe_gnt_to[15:4] == 12'd0);
    assume (acc_safe_period[31:2] == 30'd0);
  end

  wire [0:0] lane_act = fv_held_q ? safe_lane_act : 1'b0;

  // Sequencer
  wire [0:0] lane_tag;
  wire [0:0] lane_idle;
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
  wire [0:0] seq_bc_skip;
  wire [HB_PROG_AW-1:0] seq_bc_elem;
  wire seq_bc_transparent;
  wire seq_bc_log_en;
  wire seq_bc_bira_en;
  wire [31:0] seq_win_rdata;
  wire seq_aborted;
  wire seq_err_prog_p;
  wire seq_progress;
  wire [HB_PROG_AW-1:0] seq_cur_elem;

  hb_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .sched_seq_start_p(safe_seq_start_p),
      .sched_seq_alg(HB_ALG_TMARCHCM),
      .sched_seq_ustart({HB_PROG_AW{1'b0}}),
      .sched_seq_abort(safe_seq_abort),
      .sched_seq_transparent(fv_held_q),
      .sched_log_en(1'b0),
      .sched_bira_en(1'b0),
      .sched_lane_act(lane_act),
      .acc_win_rd(1'b0),
      .acc_win_wr(1'b0),
      .acc_win_addr({HB_REG_AW{1'b0}}),
      .acc_win_wdata(32'd0),
      .acc_win_strb(4'd0),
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
      .seq_bc_bira_en(seq_bc_bira_en)
  );

  // Lane of the one memory, whose read data and functional master are free
  wire [DW-1:0] fn_rdata;
  wire mem_ce;
  wire mem_we;
  wire [AW-1:0] mem_addr;
  wire [DW-1:0] mem_wdata;
  wire [DW-1:0] mem_bmask;
  wire [0:0] lane_window;
  wire lane_port_err_p;
  wire lane_fail;
  wire [HB_MS_COUNT_W-1:0] lane_fail_count;
  wire lane_cmp_valid_s1;
  wire lane_cmp_fail_s1;
  wire [DW-1:0] lane_cmp_bits_s1;
  wire [AW-1:0] lane_cmp_addr_s1;
  wire [HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  wire [HB_PROG_AW-1:0] lane_cmp_elem_s1;
  wire [15:0] lane_cmp_iter_s1;
  wire lane_bira_busy;
  wire lane_bira_fail;
  wire lane_bira_unrep;
  wire [SPARES-1:0] lane_bira_new_valid;
  wire [SPARES*HB_TARGET_W-1:0] lane_bira_new_target;
  wire [STORE_V-1:0] lane_bira_store_valid;
  wire [STORE_V*HB_TARGET_W-1:0] lane_bira_store_row;
  wire [STORE_V*7-1:0] lane_bira_store_bit;
  wire lane_log_hold;
  wire [0:0] lane_sig_valid;
  wire [DW-1:0] lane_sig_data;
  wire [0:0] lane_restore_done_p;

  hb_lane #(
      .LANE(0)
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
      .seq_bc_skip(seq_bc_skip[0]),
      .seq_bc_elem(seq_bc_elem),
      .seq_bc_transparent(seq_bc_transparent),
      .seq_bc_log_en(seq_bc_log_en),
      .seq_bc_bira_en(seq_bc_bira_en),
      .sched_lane_act(lane_act[0]),
      .sched_bira_defer(1'b0),
      .sched_por_tm(1'b0),
      .own_req(safe_req[0]),
      .own_gnt(own_gnt[0]),
      .sched_clr_p(1'b0),
      .sched_bira_clr_p(safe_seq_start_p),
      .lane_tab_valid({SPARES{1'b0}}),
      .lane_tab_target({SPARES * HB_TARGET_W{1'b0}}),
      .log_credit_free({HB_LS_COUNT_W{1'b0}}),
      .log_credit_ret_p(1'b0),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr({AW{1'b0}}),
      .fn_wdata({DW{1'b0}}),
      .fn_bmask({DW{1'b0}}),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_bmask(mem_bmask),
      .mem_rdata(mem_rdata),
      .lane_tag(lane_tag[0]),
      .lane_idle(lane_idle[0]),
      .lane_window(lane_window[0]),
      .lane_port_err_p(lane_port_err_p),
      .lane_fail(lane_fail),
      .lane_fail_count(lane_fail_count),
      .lane_cmp_valid_s1(lane_cmp_valid_s1),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .lane_cmp_op_s1(lane_cmp_op_s1),
      .lane_cmp_elem_s1(lane_cmp_elem_s1),
      .lane_cmp_iter_s1(lane_cmp_iter_s1),
      .lane_bira_busy(lane_bira_busy),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_unrep(lane_bira_unrep),
      .lane_bira_new_valid(lane_bira_new_valid),
      .lane_bira_new_target(lane_bira_new_target),
      .lane_bira_store_valid(lane_bira_store_valid),
      .lane_bira_store_row(lane_bira_store_row),
      .lane_bira_store_bit(lane_bira_store_bit),
      .lane_log_hold(lane_log_hold),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask[DW-1:0]),
      .lane_sig_valid(lane_sig_valid[0]),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p[0]),
      .sched_spare_pass(2'd0),
      .sched_spare_clr_p(1'b0),
      .lane_spare_tested(),
      .lane_spare_count(),
      .lane_spare_more(),
      .lane_spare_pos(),
      .lane_image1_valid(),
      .lane_image1_target(),
      .lane_image2_valid(),
      .lane_image2_target()
  );

  // In-field manager
  wire [0:0] own_intact;
  wire safe_err_safe_p;
  wire safe_err_gnt_p;
  wire [0:0] safe_failed_set;
  wire [0:0] safe_skipped_set;
  wire [31:0] safe_status;

  hb_safe u_safe (
      .clk(clk),
      .rst_n(rst_n),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .sched_ready(1'b1),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_req(1'b0),
      .seq_done_p(seq_done_p),
      .own_gnt(own_gnt),
      .lane_window(lane_window),
      .lane_sig_valid(lane_sig_valid),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .safe_seq_start_p(safe_seq_start_p),
      .safe_seq_abort(safe_seq_abort),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask),
      .safe_req(safe_req),
      .own_intact(own_intact),
      .safe_err_safe_p(safe_err_safe_p),
      .safe_err_gnt_p(safe_err_gnt_p),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .safe_status(safe_status)
  );

  // Release bound, counted as the checker counts it: from the cycle in which the manager
  // sees the grant low inside its window to the falling request
  localparam integer BOUND = 2 * DEPTH + 64;
  localparam integer CW = 12;

  wire fv_release_seen = u_safe.in_window && u_safe.window_q && !u_safe.gnt_q;
  reg fv_releasing_q;
  reg [CW-1:0] fv_release_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_releasing_q <= 1'b0;
      fv_release_q   <= {CW{1'b0}};
    end else if (safe_req == 1'b0) begin
      fv_releasing_q <= 1'b0;
      fv_release_q   <= {CW{1'b0}};
    end else if (fv_releasing_q || fv_release_seen) begin
      fv_releasing_q <= 1'b1;
      if (fv_release_q != {CW{1'b1}}) fv_release_q <= fv_release_q + 1'b1;
    end
  end

  // State codes of hb_safe, hb_safe_lane, hb_seq and hb_agen. They must follow any change of
  // encoding in those units.
  localparam [2:0] SAFE_IDLE = 3'd0;
  localparam [2:0] SAFE_CLAIM = 3'd1;
  localparam [2:0] SAFE_REQ = 3'd2;
  localparam [2:0] SAFE_CHECK = 3'd3;
  localparam [2:0] SAFE_MARCH = 3'd4;
  localparam [2:0] SAFE_RESTORE = 3'd5;
  localparam [3:0] LANE_IDLE = 4'd0;
  localparam [3:0] LANE_CHECK1 = 4'd2;
  localparam [3:0] LANE_RD0 = 4'd3;
  localparam [3:0] LANE_GAP = 4'd5;
  localparam [3:0] LANE_CW0 = 4'd6;
  localparam [3:0] LANE_CW1 = 4'd7;
  localparam [3:0] LANE_DRAIN = 4'd8;
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_RUN = 2'd1;
  localparam [1:0] SEQ_PAUSE = 2'd2;
  localparam [1:0] PHASE_OP = 2'd0;
  localparam [1:0] PHASE_UNUSED = 2'd3;

  localparam integer ROWS = HB_MEM_ROWS[15:0];
  localparam integer CMUX = HB_MEM_CMUX[15:0];
  localparam integer STOP_MAX = 33;
  localparam integer DRAIN_MAX = 12;

  wire [2:0] safe_state = u_safe.state_q;
  wire [3:0] lane_state = u_lane.u_safe.state_q;
  wire [1:0] seq_state = u_seq.seq_state_q;

  // Restore and drain counters
  reg [CW-1:0] fv_restore_q;
  reg [CW-1:0] fv_drain_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_restore_q <= {CW{1'b0}};
      fv_drain_q   <= {CW{1'b0}};
    end else begin
      if (safe_state != SAFE_RESTORE) fv_restore_q <= {CW{1'b0}};
      else if (fv_restore_q != {CW{1'b1}}) fv_restore_q <= fv_restore_q + 1'b1;
      if (lane_state != LANE_DRAIN) fv_drain_q <= {CW{1'b0}};
      else if (fv_drain_q != {CW{1'b1}}) fv_drain_q <= fv_drain_q + 1'b1;
    end
  end

  // Restore position in the element's count order. After the last pair of a restore to the
  // end the count has wrapped to zero, so it is taken as N there.
  wire [CW-1:0] restore_index = u_lane.lane_bc_order_s0 ?
      (u_lane.u_safe.col_q * ROWS + u_lane.u_safe.row_q) :
      (u_lane.u_safe.row_q * CMUX + u_lane.u_safe.col_q);
  wire [CW-1:0] stop_index = u_lane.lane_bc_order_s0 ?
      (u_lane.u_safe.stop_col_q * ROWS + u_lane.u_safe.stop_row_q) :
      (u_lane.u_safe.stop_row_q * CMUX + u_lane.u_safe.stop_col_q);
  wire restore_wrapped = u_lane.u_safe.to_end_q && u_lane.u_safe.last_group_q &&
      ((lane_state == LANE_GAP) || (lane_state == LANE_CW0) || (lane_state == LANE_CW1));
  wire [CW-1:0] restore_reached = restore_wrapped ? DEPTH[CW-1:0] : restore_index;
  wire lane_issuing = (lane_state >= LANE_RD0) && (lane_state <= LANE_CW1);
  wire march_stopping = (safe_state == SAFE_MARCH) && u_safe.release_q && u_safe.seq_run_q;
  wire test_open = (safe_state >= SAFE_CHECK) && (safe_state <= SAFE_RESTORE);

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      if (fv_releasing_q) assert (fv_release_q <= BOUND);

      // Manager states
      assert (safe_state <= SAFE_RESTORE);
      assert (lane_state <= LANE_DRAIN);
      if (!fv_releasing_q) assert (fv_release_q == 0);
      if ((safe_state == SAFE_CLAIM) || (safe_state == SAFE_REQ)) assert (!fv_releasing_q);
      if ((safe_state == SAFE_IDLE) && fv_releasing_q) assert (safe_req == 1'b0);
      if (test_open) assert (safe_req == 1'b1);
      if ((safe_state >= SAFE_REQ) && (safe_state <= SAFE_RESTORE))
        assert (fv_held_q && u_safe.mem_q == 1'b1);
      if (test_open)
        assert (u_seq.seq_bc_transparent_q && u_lane.lane_transparent_s0 && u_lane.lane_act_s0);
      if (u_safe.release_q && (safe_req == 1'b1)) assert (fv_releasing_q);
      if (safe_state == SAFE_RESTORE) assert (fv_releasing_q);
      if (((safe_state == SAFE_CHECK) || (safe_state == SAFE_MARCH)) && fv_releasing_q)
        assert (u_safe.release_q);
      if (safe_state <= SAFE_REQ) assert (!u_safe.seq_run_q && u_lane.lane_idle);
      if (safe_state == SAFE_REQ) assert (!u_safe.release_q);
      if ((safe_state == SAFE_CHECK) || (safe_state == SAFE_RESTORE)) assert (!u_safe.seq_run_q);
      if ((safe_state == SAFE_REQ) || (safe_state == SAFE_CHECK))
        assert (!u_safe.seq_ended_q && (u_safe.drain_q == 3'd0));
      if (u_safe.seq_run_q) assert (!u_safe.seq_ended_q && (u_safe.drain_q == 3'd0));
      if (safe_state != SAFE_RESTORE) assert (lane_state <= LANE_CHECK1);
      if ((safe_state != SAFE_CHECK) && (safe_state != SAFE_RESTORE))
        assert (lane_state == LANE_IDLE);

      // Sequencer and address generator against the manager
      assert (!u_seq.seq_bc_log_en_q && !u_seq.seq_bc_bira_en_q && !u_lane.lane_log_live_s0);
      assert (u_lane.u_agen.agen_phase != PHASE_UNUSED);
      if (!u_lane.u_agen.agen_busy) assert (u_lane.u_agen.agen_phase == PHASE_OP);
      if ((seq_state != SEQ_IDLE) || u_seq.seq_done_q)
        assert ((safe_state == SAFE_MARCH) && u_safe.seq_run_q);
      if ((safe_state == SAFE_MARCH) && u_safe.seq_run_q)
        assert ((seq_state != SEQ_IDLE) || u_safe.start_p_q || u_seq.seq_done_q);
      if (u_safe.start_p_q)
        assert ((seq_state == SEQ_IDLE) && !u_seq.seq_done_q && (safe_state == SAFE_MARCH));
      if (seq_state == SEQ_IDLE) assert (!u_seq.seq_bc_abort_q);
      if ((seq_state == SEQ_IDLE) && !u_seq.seq_done_q) assert (!u_lane.lane_bc_abort_s0);
      if (seq_state == SEQ_IDLE)
        assert (!u_seq.seq_bc_start_q && !u_lane.lane_bc_start_s0 && !u_lane.u_agen.agen_busy && !u_lane.agen_valid_s1);
      if (!u_seq.seq_bc_start_q) assert (u_lane.lane_bc_tag_s0 == u_seq.seq_bc_tag_q);
      if (!u_seq.seq_bc_start_q && !u_lane.lane_bc_start_s0 && !u_lane.u_agen.agen_busy)
        assert (u_lane.agen_tag == u_lane.lane_bc_tag_s0);

      // Stop after a release
      if ((safe_state == SAFE_CHECK) && fv_releasing_q)
        assert (fv_release_q <= {7'd0, u_safe.check_wait_q} + 1);
      if (march_stopping && ((seq_state == SEQ_RUN) || (seq_state == SEQ_PAUSE)))
        assert (fv_release_q <= 1);
      if (march_stopping && (seq_state != SEQ_IDLE) && !u_seq.seq_bc_abort_q)
        assert (fv_release_q <= 1);
      if (march_stopping && u_lane.u_agen.agen_busy && !u_lane.lane_bc_abort_s0)
        assert (fv_release_q <= 3);
      if (march_stopping && u_lane.u_agen.agen_busy) assert (fv_release_q <= 6);
      if (march_stopping && u_lane.agen_valid_s1) assert (fv_release_q <= 7);
      if (march_stopping && u_lane.port_busy) assert (fv_release_q <= 18);
      if (march_stopping && !u_lane.lane_idle) assert (fv_release_q <= 20);
      if ((safe_state == SAFE_MARCH) && fv_releasing_q) assert (fv_release_q <= STOP_MAX);

      // Restore at two slots per address
      if (safe_state == SAFE_RESTORE) assert (fv_release_q <= STOP_MAX + 1 + fv_restore_q);
      if ((safe_state == SAFE_RESTORE) && (lane_state == LANE_IDLE))
        assert (
          (u_safe.restore_p_q && (fv_restore_q == 0)) ||
          (u_lane.lane_safe_restore_s0 && (fv_restore_q == 1)) ||
          (u_lane.u_safe.safe_restore_done_p && (fv_restore_q <= 2 * DEPTH + DRAIN_MAX + 4)) ||
          (u_safe.restore_done_q && (fv_restore_q <= 2 * DEPTH + DRAIN_MAX + 5)));
      if ((safe_state == SAFE_RESTORE) && lane_issuing)
        assert (fv_restore_q <= 2 + 2 * restore_reached);
      if (lane_issuing && !u_lane.u_safe.to_end_q) assert (restore_index <= stop_index);
      if ((lane_state == LANE_RD0) && !u_lane.u_safe.to_end_q) assert (restore_index < stop_index);
      if ((safe_state == SAFE_RESTORE) && (lane_state == LANE_DRAIN))
        assert (fv_restore_q <= 3 + 2 * DEPTH + fv_drain_q);
      if (lane_state == LANE_DRAIN) assert (fv_drain_q <= DRAIN_MAX);
    end
  end

endmodule

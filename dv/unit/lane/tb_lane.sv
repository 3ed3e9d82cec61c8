// Lane test on every memory of the small build: backgrounds and neighborhood patterns in the
// physical array, compares, fail counts, hammer with the analysis and log holds, abort and
// the broadcast timing, with the bound checkers on

`include "tb_lane_env.svh"

module tb_lane;
  import tb_lane_env_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int WATCHDOG = 2_000_000;
  localparam int NM = HB_NMEM;

  logic clk = 0;
  logic rst_n = 0;
  // Log stand-in: its free entries less the fails of memory 3 that it took, plus the entries
  // that software freed, each free with its credit return in the same cycle
  logic [HB_LS_COUNT_W-1:0] log_credit_free = 0;
  logic log_credit_ret_p = 0;
  bit log_taking = 0;
  int log_fails = 0;
  int log_frees = 0;
  wire [HB_LS_COUNT_W-1:0] log_free_now =
      log_credit_free - HB_LS_COUNT_W'(log_fails) + HB_LS_COUNT_W'(log_frees);
  logic seq_bc_bira_en = 0;
  logic sched_bira_clr_p = 0;
  bit logged_done;
  bit gap_watch = 0;
  logic [NM-1:0] sched_lane_act = 0;
  logic sched_por_tm = 0;
  logic [NM-1:0] own_req = 0;
  logic [NM-1:0] own_gnt = 0;
  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  logic [NM-1:0] lane_window;
  logic [NM-1:0] lane_port_err_p;
  logic [NM-1:0] lane_fail;
  logic [NM*HB_MS_COUNT_W-1:0] lane_fail_count;
  logic [NM-1:0] lane_bira_busy;
  logic [NM-1:0] lane_bira_fail;
  logic [NM-1:0] lane_bira_unrep;
  int cycle = 0;
  int port_error_cycles = 0;

  always #5 clk = !clk;

  tb_lane_seq #(
      .NM(NM)
  ) sequencer (
      .clk(clk),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_lane: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_lane: watchdog");
    end
    if (rst_n && lane_port_err_p != 0) port_error_cycles++;
  end

  for (genvar lane = 0; lane < NM; lane++) begin : g_lane
    localparam int AW = HB_MEM_AW[16*lane+:16];
    localparam int DW = HB_MEM_WIDTH[16*lane+:16];
    localparam int AOFF = HB_MEM_AOFF[16*lane+:16];
    localparam int DOFF = HB_MEM_DOFF[16*lane+:16];

    logic mem_ce;
    logic mem_we;
    logic [AW-1:0] mem_addr;
    logic [AW-1:0] mem_waddr;
    logic [DW-1:0] mem_wdata;
    logic [DW-1:0] mem_bmask;
    logic [DW-1:0] mem_rdata;
    logic [DW-1:0] fn_rdata;
    logic [HB_SPARE_ROWS+HB_SPARE_COLS-1:0] bira_new_valid;
    logic [(HB_SPARE_ROWS+HB_SPARE_COLS)*HB_TARGET_W-1:0] bira_new_target;

    // Reads held by the analysis alone, and log holds
    int bira_hold_cycles = 0;
    int log_hold_cycles = 0;

    always @(posedge clk) begin
      if (u_lane.u_agen.credit_hold && !u_lane.u_agen.log_hold) bira_hold_cycles++;
      if (u_lane.agen_hold) log_hold_cycles++;
    end

    // Shortest and longest gap between two reads while gap_watch is set
    int read_cycle = -1;
    int read_gap_min = 0;
    int read_gap_max = 0;

    always @(posedge clk) begin
      if (gap_watch && u_lane.agen_rd_s1) begin
        if (read_cycle >= 0) begin
          int gap;
          gap = cycle - read_cycle;
          if (read_gap_min == 0 || gap < read_gap_min) read_gap_min <= gap;
          if (gap > read_gap_max) read_gap_max <= gap;
        end
        read_cycle <= cycle;
      end
    end

    // Last failing compare: the address read for the log, its operation, and the address
    // and pair flag that the analysis and the spare test take
    int fail_addr = -1;
    int fail_op = -1;
    int fail_bira_addr = -1;
    bit fail_pair_read = 0;

    always @(posedge clk) begin
      if (u_lane.lane_cmp_fail_s1) begin
        fail_addr <= int'(u_lane.lane_cmp_addr_s1);
        fail_op <= int'(u_lane.lane_cmp_op_s1);
        fail_bira_addr <= int'(u_lane.cmp_bira_addr_s1);
        fail_pair_read <= u_lane.cmp_pair_read_s1;
      end
    end

    hb_lane #(
        .LANE(lane)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .seq_bc_start(sequencer.seq_bc_start),
        .seq_bc_tag(sequencer.seq_bc_tag),
        .seq_bc_run(sequencer.seq_bc_run),
        .seq_bc_abort(sequencer.seq_bc_abort),
        .seq_bc_ops(sequencer.seq_bc_ops),
        .seq_bc_pair(sequencer.seq_bc_pair),
        .seq_bc_nops(sequencer.seq_bc_nops),
        .seq_bc_dir(sequencer.seq_bc_dir),
        .seq_bc_order(sequencer.seq_bc_order),
        .seq_bc_amode(sequencer.seq_bc_amode),
        .seq_bc_bg(sequencer.seq_bc_bg),
        .seq_bc_hammer(sequencer.seq_bc_hammer),
        .seq_bc_iter(sequencer.seq_bc_iter),
        .seq_bc_skip(sequencer.seq_bc_skip[lane]),
        .seq_bc_elem(sequencer.seq_bc_elem),
        .seq_bc_transparent(1'b0),
        .seq_bc_log_en(sequencer.seq_bc_log_en),
        .seq_bc_bira_en(seq_bc_bira_en),
        .sched_lane_act(sched_lane_act[lane]),
        .sched_bira_defer(1'b0),
        .sched_por_tm(sched_por_tm),
        .own_req(own_req[lane]),
        .own_gnt(own_gnt[lane]),
        .sched_clr_p(sequencer.sched_clr_p),
        .sched_bira_clr_p(sched_bira_clr_p),
        .lane_tab_valid('0),
        .lane_tab_target('0),
        .log_credit_free(log_free_now),
        .log_credit_ret_p(log_credit_ret_p),
        .fn_ce(!HB_MEM_CE_POL[16*lane]),
        .fn_we(!HB_MEM_WE_POL[16*lane]),
        .fn_addr({AW{1'b0}}),
        .fn_waddr({AW{1'b0}}),
        .fn_wdata({DW{1'b0}}),
        .fn_bmask({DW{1'b0}}),
        .fn_rdata(fn_rdata),
        .mem_ce(mem_ce),
        .mem_we(mem_we),
        .mem_addr(mem_addr),
        .mem_waddr(mem_waddr),
        .mem_wdata(mem_wdata),
        .mem_bmask(mem_bmask),
        .mem_rdata(mem_rdata),
        .lane_tag(lane_tag[lane]),
        .lane_idle(lane_idle[lane]),
        .lane_window(lane_window[lane]),
        .lane_port_err_p(lane_port_err_p[lane]),
        .lane_fail(lane_fail[lane]),
        .lane_fail_count(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]),
        .lane_bira_busy(lane_bira_busy[lane]),
        .lane_bira_fail(lane_bira_fail[lane]),
        .lane_bira_unrep(lane_bira_unrep[lane]),
        .lane_bira_new_valid(bira_new_valid),
        .lane_bira_new_target(bira_new_target),
        .safe_check_p(1'b0),
        .safe_restore_p(1'b0),
        .safe_check_mask({DW{1'b0}}),
        .lane_sig_valid(),
        .lane_sig_data(),
        .lane_restore_done_p(),
        .sched_spare_pass(2'd0),
        .sched_spare_clr_p(1'b0)
    );

    tb_lane_sram #(
        .LANE(lane),
        .TWO_PORT(HB_MEM_PORTS[16*lane+:16] == 2),
        .ROWS(HB_MEM_ROWS[16*lane+:16]),
        .CMUX(HB_MEM_CMUX[16*lane+:16]),
        .AW(AW),
        .DW(DW),
        .RLAT(HB_MEM_RLAT[16*lane+:16]),
        .CE_POL(HB_MEM_CE_POL[16*lane+:16]),
        .WE_POL(HB_MEM_WE_POL[16*lane+:16]),
        .MASK_POL(HB_MEM_MASK_POL[16*lane+:16]),
        .LAYOUT(HB_MEM_LAYOUT[16*lane+:16]),
        .TWIST(HB_MEM_TWIST[16*lane+:16]),
        .APERM(HB_MEM_APERM[64*lane+:64]),
        .AINV(HB_MEM_AINV[16*lane+:16])
    ) u_sram (
        .clk(clk),
        .mem_ce(mem_ce),
        .mem_we(mem_we),
        .mem_addr(mem_addr),
        .mem_waddr(mem_waddr),
        .mem_wdata(mem_wdata),
        .mem_bmask(mem_bmask),
        .mem_rdata(mem_rdata)
    );
  end

  always @(posedge clk) if (log_taking && g_lane[3].u_lane.lane_cmp_fail_s1) log_fails <= log_fails + 1;

  // One element with every field scrambled after the start
  task automatic element(logic [23:0] ops, int nops, bit dir, bit order, int amode, int bg,
                         int hammer, int iter, logic [NM-1:0] skip, int abort_after = -1,
                         logic [HB_PAIR_W-1:0] pair = 0);
    sequencer.start(ops, nops, dir, order, amode, bg, hammer, iter, skip, 0,
                    sequencer.SCRAMBLE_ALL, pair);
    sequencer.barrier(abort_after);
    sequencer.seq_bc_abort = 0;
  endtask

  // Lanes whose word-oriented background count is at most the iteration
  function automatic logic [NM-1:0] past_wbg(int iter);
    logic [NM-1:0] mask;
    for (int lane = 0; lane < NM; lane++) mask[lane] = iter >= HB_MEM_WBG[16*lane+:16];
    return mask;
  endfunction

  task automatic check_lane(int lane, int bg, int iter, bit inv, bit flipped = 0);
    case (lane)
      0: g_lane[0].u_sram.check_array(bg, iter, inv, flipped);
      1: g_lane[1].u_sram.check_array(bg, iter, inv, flipped);
      2: g_lane[2].u_sram.check_array(bg, iter, inv, flipped);
      3: g_lane[3].u_sram.check_array(bg, iter, inv, flipped);
      4: g_lane[4].u_sram.check_array(bg, iter, inv, flipped);
      5: g_lane[5].u_sram.check_array(bg, iter, inv, flipped);
      6: g_lane[6].u_sram.check_array(bg, iter, inv, flipped);
      default: g_lane[7].u_sram.check_array(bg, iter, inv, flipped);
    endcase
  endtask

  // Lanes larger than a word count sit out the long neighborhood sweeps
  function automatic logic [NM-1:0] deeper_than(int words);
    logic [NM-1:0] mask;
    for (int lane = 0; lane < NM; lane++) mask[lane] = int'(HB_MEM_DEPTH[16*lane+:16]) > words;
    return mask;
  endfunction

  task automatic check_active(logic [NM-1:0] skip, int bg, int iter, bit inv, bit flipped = 0);
    for (int lane = 0; lane < NM; lane++) if (!skip[lane]) check_lane(lane, bg, iter, inv, flipped);
  endtask

  task automatic expect_counts(int lane_with_fault, int fails, string what);
    for (int lane = 0; lane < NM; lane++) begin
      int want;
      want = (lane == lane_with_fault) ? fails : 0;
      check(
          lane_fail[lane] == (want != 0) &&
                int'(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]) == want,
          $sformatf(
          "%s: lane %0d fail %0d count %0d, expected %0d",
          what,
          lane,
          lane_fail[lane],
          lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W],
          want
          ));
    end
  endtask

  task automatic check_arrays(int bg, int iter, bit inv);
    g_lane[0].u_sram.check_array(bg, iter, inv);
    g_lane[1].u_sram.check_array(bg, iter, inv);
    g_lane[2].u_sram.check_array(bg, iter, inv);
    g_lane[3].u_sram.check_array(bg, iter, inv);
    g_lane[4].u_sram.check_array(bg, iter, inv);
    g_lane[5].u_sram.check_array(bg, iter, inv);
    g_lane[6].u_sram.check_array(bg, iter, inv);
    g_lane[7].u_sram.check_array(bg, iter, inv);
  endtask

  // A stuck-at-1 cell at the same place in every memory
  task automatic stuck_all(bit on, int row, int col);
    g_lane[0].u_sram.stuck_on = on;
    g_lane[1].u_sram.stuck_on = on;
    g_lane[2].u_sram.stuck_on = on;
    g_lane[3].u_sram.stuck_on = on;
    g_lane[4].u_sram.stuck_on = on;
    g_lane[5].u_sram.stuck_on = on;
    g_lane[6].u_sram.stuck_on = on;
    g_lane[7].u_sram.stuck_on = on;
    g_lane[0].u_sram.stuck_row = row;
    g_lane[1].u_sram.stuck_row = row;
    g_lane[2].u_sram.stuck_row = row;
    g_lane[3].u_sram.stuck_row = row;
    g_lane[4].u_sram.stuck_row = row;
    g_lane[5].u_sram.stuck_row = row;
    g_lane[6].u_sram.stuck_row = row;
    g_lane[7].u_sram.stuck_row = row;
    g_lane[0].u_sram.stuck_col = col;
    g_lane[1].u_sram.stuck_col = col;
    g_lane[2].u_sram.stuck_col = col;
    g_lane[3].u_sram.stuck_col = col;
    g_lane[4].u_sram.stuck_col = col;
    g_lane[5].u_sram.stuck_col = col;
    g_lane[6].u_sram.stuck_col = col;
    g_lane[7].u_sram.stuck_col = col;
    g_lane[0].u_sram.stuck_value = 1;
    g_lane[1].u_sram.stuck_value = 1;
    g_lane[2].u_sram.stuck_value = 1;
    g_lane[3].u_sram.stuck_value = 1;
    g_lane[4].u_sram.stuck_value = 1;
    g_lane[5].u_sram.stuck_value = 1;
    g_lane[6].u_sram.stuck_value = 1;
    g_lane[7].u_sram.stuck_value = 1;
  endtask

  // Spare row that the stuck cell needs, as the repair table's row of the pin address
  function automatic int stuck_repair_row(int lane);
    int pin;
    case (lane)
      0: pin = g_lane[0].u_sram.stuck_pin();
      1: pin = g_lane[1].u_sram.stuck_pin();
      2: pin = g_lane[2].u_sram.stuck_pin();
      3: pin = g_lane[3].u_sram.stuck_pin();
      4: pin = g_lane[4].u_sram.stuck_pin();
      5: pin = g_lane[5].u_sram.stuck_pin();
      6: pin = g_lane[6].u_sram.stuck_pin();
      default: pin = g_lane[7].u_sram.stuck_pin();
    endcase
    return pin >> HB_MEM_CAW[16*lane+:16];
  endfunction

  function automatic int lane_bira_hold_cycles(int lane);
    case (lane)
      0: return g_lane[0].bira_hold_cycles;
      1: return g_lane[1].bira_hold_cycles;
      2: return g_lane[2].bira_hold_cycles;
      3: return g_lane[3].bira_hold_cycles;
      4: return g_lane[4].bira_hold_cycles;
      5: return g_lane[5].bira_hold_cycles;
      6: return g_lane[6].bira_hold_cycles;
      default: return g_lane[7].bira_hold_cycles;
    endcase
  endfunction

  function automatic int lane_new_row(int lane);
    case (lane)
      0: return g_lane[0].bira_new_valid[0] ? int'(g_lane[0].bira_new_target[HB_TARGET_W-1:0]) : -1;
      1: return g_lane[1].bira_new_valid[0] ? int'(g_lane[1].bira_new_target[HB_TARGET_W-1:0]) : -1;
      2: return g_lane[2].bira_new_valid[0] ? int'(g_lane[2].bira_new_target[HB_TARGET_W-1:0]) : -1;
      3: return g_lane[3].bira_new_valid[0] ? int'(g_lane[3].bira_new_target[HB_TARGET_W-1:0]) : -1;
      4: return g_lane[4].bira_new_valid[0] ? int'(g_lane[4].bira_new_target[HB_TARGET_W-1:0]) : -1;
      5: return g_lane[5].bira_new_valid[0] ? int'(g_lane[5].bira_new_target[HB_TARGET_W-1:0]) : -1;
      6: return g_lane[6].bira_new_valid[0] ? int'(g_lane[6].bira_new_target[HB_TARGET_W-1:0]) : -1;
      default:
      return g_lane[7].bira_new_valid[0] ? int'(g_lane[7].bira_new_target[HB_TARGET_W-1:0]) : -1;
    endcase
  endfunction

  // Per-lane values of the generate block, which a function can reach only by a constant index
`define TB_LANE_GET(expr) \
    case (lane) \
      0: return g_lane[0].expr; \
      1: return g_lane[1].expr; \
      2: return g_lane[2].expr; \
      3: return g_lane[3].expr; \
      4: return g_lane[4].expr; \
      5: return g_lane[5].expr; \
      6: return g_lane[6].expr; \
      default: return g_lane[7].expr; \
    endcase

  function automatic int lane_both_ports(int lane);
    `TB_LANE_GET(u_sram.both_ports)
  endfunction

  function automatic int lane_pin_at(int lane, int r, int c);
    `TB_LANE_GET(u_sram.pin_at(r, c))
  endfunction

  function automatic int lane_stuck_pin(int lane);
    `TB_LANE_GET(u_sram.stuck_pin())
  endfunction

  function automatic int lane_stuck_position(int lane);
    `TB_LANE_GET(u_sram.stuck_position())
  endfunction

  function automatic int lane_fail_addr(int lane);
    `TB_LANE_GET(fail_addr)
  endfunction

  function automatic int lane_fail_op(int lane);
    `TB_LANE_GET(fail_op)
  endfunction

  function automatic int lane_fail_bira_addr(int lane);
    `TB_LANE_GET(fail_bira_addr)
  endfunction

  function automatic bit lane_fail_pair_read(int lane);
    `TB_LANE_GET(fail_pair_read)
  endfunction

  function automatic int lane_read_gap_min(int lane);
    `TB_LANE_GET(read_gap_min)
  endfunction

  function automatic int lane_read_gap_max(int lane);
    `TB_LANE_GET(read_gap_max)
  endfunction

  function automatic bit two_port(int lane);
    return HB_MEM_PORTS[16*lane+:16] == 16'd2;
  endfunction

  // Secondary accesses of the two-port March: both pairs of every word in element 0 when the
  // row has a second position, and both pairs of every word with a partner row in elements 1
  // and 2
  function automatic int march_secondaries(int lane);
    int rows;
    int cmux;
    rows = int'(HB_MEM_ROWS[16*lane+:16]);
    cmux = int'(HB_MEM_CMUX[16*lane+:16]);
    if (!two_port(lane)) return 0;
    return 2 * ((cmux > 1) ? rows * cmux : 0) + 2 * (rows - 1) * cmux + 2 * (rows - 2) * cmux;
  endfunction

  // One stuck-cell fail per lane as a pair read sees it: the address read for the log, the
  // operation, the pair flag, and the analysis row with the spare row that it takes
  task automatic expect_pair_fail(logic [NM-1:0] lanes, int op_index, int row_offset,
                                  string what);
    for (int lane = 0; lane < NM; lane++) begin
      int want_count;
      int want_bira;
      bit want_pair;
      want_count = lanes[lane] ? 1 : 0;
      want_pair = two_port(lane);
      want_bira = two_port(lane) ? lane_pin_at(
          lane, 37 + row_offset, lane_stuck_position(lane)
      ) : lane_stuck_pin(lane);
      check(int'(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]) == want_count, $sformatf(
            "%s: lane %0d count %0d, expected %0d",
            what,
            lane,
            lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W],
            want_count
            ));
      if (!lanes[lane]) begin
        check(!lane_bira_fail[lane] && lane_new_row(lane) == -1, $sformatf(
              "%s: lane %0d analysis fail %0d spare row %0d, expected none",
              what,
              lane,
              lane_bira_fail[lane],
              lane_new_row(lane)
              ));
        continue;
      end
      check(lane_fail_addr(lane) == lane_stuck_pin(lane) && lane_fail_op(lane) == op_index &&
                lane_fail_pair_read(lane) == want_pair && lane_fail_bira_addr(lane) == want_bira,
            $sformatf(
            "%s: lane %0d record address %0h operation %0d pair read %0d analysis address %0h, expected %0h %0d %0d %0h",
            what,
            lane,
            lane_fail_addr(lane),
            lane_fail_op(lane),
            lane_fail_pair_read(lane),
            lane_fail_bira_addr(lane),
            lane_stuck_pin(lane),
            op_index,
            want_pair,
            want_bira
            ));
      check(lane_bira_fail[lane] && !lane_bira_unrep[lane] &&
                lane_new_row(lane) == (want_bira >> HB_MEM_CAW[16*lane+:16]), $sformatf(
            "%s: lane %0d analysis fail %0d unrepairable %0d spare row %0d, expected %0d",
            what,
            lane,
            lane_bira_fail[lane],
            lane_bira_unrep[lane],
            lane_new_row(lane),
            want_bira >> HB_MEM_CAW[16*lane+:16]
            ));
    end
  endtask

  task automatic start_analysis();
    @(negedge clk);
    sched_bira_clr_p = 1;
    @(negedge clk);
    sched_bira_clr_p = 0;
  endtask

  task automatic wait_analysis();
    repeat (12) @(negedge clk);
    for (int n = 0; n < 1000 && lane_bira_busy != 0; n++) @(negedge clk);
    check(lane_bira_busy == 0, "analysis still busy after the pass");
  endtask

  // Every lane of the session took exactly its stuck cell's row, and the others nothing
  task automatic expect_spare_rows(logic [NM-1:0] lanes, string what);
    for (int lane = 0; lane < NM; lane++) begin
      int want;
      int got;
      want = lanes[lane] ? stuck_repair_row(lane) : -1;
      got  = lane_new_row(lane);
      check(lane_bira_fail[lane] == lanes[lane] && !lane_bira_unrep[lane] && got == want,
            $sformatf(
            "%s: lane %0d fail %0d unrepairable %0d spare row %0d, expected %0d",
            what,
            lane,
            lane_bira_fail[lane],
            lane_bira_unrep[lane],
            got,
            want
            ));
    end
  endtask

  initial begin
    logic [  23:0] w0;
    logic [  23:0] r0;
    logic [  23:0] r1;
    logic [  23:0] rwc0;
    logic [  23:0] npsf_base;
    logic [NM-1:0] skip_some;
    bench = "tb_lane";
    w0 = {21'd0, op(HB_OPK_W, 0)};
    r0 = {21'd0, op(HB_OPK_R, 0)};
    r1 = {21'd0, op(HB_OPK_R, 1)};
    rwc0 = {21'd0, op(HB_OPK_RWC, 0)};
    npsf_base = {12'd0, op(HB_OPK_W, 0), op(HB_OPK_R, 1), op(HB_OPK_W, 1), op(HB_OPK_R, 0)};
    repeat (4) @(negedge clk);
    rst_n = 1;
    sched_por_tm = 1;
    sched_lane_act = {NM{1'b1}};
    sequencer.seq_bc_run = 1;
    repeat (2) @(negedge clk);

    // Every background lands as its physical pattern and reads back clean
    for (int bg = 0; bg <= 4; bg++) begin
      for (int iter = 0; iter < ((bg == 4) ? HB_MAX_WBG : 1); iter++) begin
        logic [NM-1:0] skip;
        skip = (bg == 4) ? past_wbg(iter) : '0;
        element(w0, 0, 0, 0, 0, bg, 1, iter, skip);
        if (bg != 4) check_arrays(bg, 0, 0);
        element(r0, 0, 1, 1, 0, bg, 1, iter, skip);
        element(rwc0, 0, 0, 1, 0, bg, 1, iter, skip);
        if (bg != 4) check_arrays(bg, 0, 1);
        element(r1, 0, 1, 0, 0, bg, 1, iter, skip);
      end
    end

    // Neighborhood patterns of both sets at every step and past step 15: the write lands as
    // the physical pattern, the polarity moves only the base cells, and every read is clean.
    // Steps 0, 5, 15 and 21 run on every memory, the others on memories up to 2,048 words.
    for (int bg = 5; bg <= 6; bg++) begin
      for (int iter = 0; iter < 22; iter++) begin
        logic [NM-1:0] skip;
        if (iter > 15 && iter != 21) continue;
        skip = (iter == 0 || iter == 5 || iter == 15 || iter == 21) ? '0 : deeper_than(2048);
        element(w0, 0, iter[0], iter[1], 0, bg, 1, iter, skip);
        check_active(skip, bg, iter, 0);
        element(npsf_base, 3, 0, 0, 0, bg, 1, iter, skip);
        check_active(skip, bg, iter, 0);
        element({21'd0, op(HB_OPK_W, 1)}, 0, 1, 0, 0, bg, 1, iter, skip);
        check_active(skip, bg, iter, 1);
        element(r1, 0, 0, 1, 0, bg, 1, iter, skip);
      end
    end

    // A read-then-write-complement on a neighborhood pattern inverts the whole word
    element(w0, 0, 0, 0, 0, 5, 1, 6, 0);
    element(rwc0, 0, 1, 0, 0, 5, 1, 6, 0);
    for (int lane = 0; lane < NM; lane++) check_lane(lane, 5, 6, 0, 1);
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);

    // Word-oriented backgrounds within each memory's own bound
    for (int iter = 0; iter < HB_MAX_WBG; iter++) begin
      element(w0, 0, 0, 0, 0, 4, 1, iter, 0);
      for (int lane = 0; lane < NM; lane++) begin
        if (iter < HB_MEM_WBG[16*lane+:16]) begin
          case (lane)
            0: g_lane[0].u_sram.check_array(4, iter, 0);
            1: g_lane[1].u_sram.check_array(4, iter, 0);
            2: g_lane[2].u_sram.check_array(4, iter, 0);
            3: g_lane[3].u_sram.check_array(4, iter, 0);
            4: g_lane[4].u_sram.check_array(4, iter, 0);
            5: g_lane[5].u_sram.check_array(4, iter, 0);
            6: g_lane[6].u_sram.check_array(4, iter, 0);
            default: g_lane[7].u_sram.check_array(4, iter, 0);
          endcase
        end
      end
    end
    repeat (12) @(negedge clk);
    expect_counts(-1, 0, "clean memories");

    // A skipped lane issues nothing and keeps its old contents
    skip_some = 8'b0110_1001;
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);
    element({21'd0, op(HB_OPK_W, 1)}, 0, 1, 0, 0, 0, 1, 0, skip_some);
    for (int lane = 0; lane < NM; lane++) check_lane(lane, 0, 0, !skip_some[lane]);
    element(r0, 0, 0, 1, 0, 0, 1, 0, ~skip_some);
    element(r1, 0, 1, 0, 0, 0, 1, 0, skip_some);
    element({21'd0, op(HB_OPK_W, 1)}, 0, 0, 0, HB_AMODE_WL, 0, 1, 3, {NM{1'b1}});
    for (int lane = 0; lane < NM; lane++) check_lane(lane, 0, 0, !skip_some[lane]);
    repeat (12) @(negedge clk);
    expect_counts(-1, 0, "skipped lanes");

    // A stuck-at-1 cell: one fail per read of its word, hammer included
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);
    g_lane[3].u_sram.stuck_on = 1;
    g_lane[3].u_sram.stuck_row = 37;
    g_lane[3].u_sram.stuck_col = 21;
    g_lane[3].u_sram.stuck_value = 1;
    element(r0, 0, 0, 0, 0, 0, 1, 0, 0);
    element({18'd0, op(HB_OPK_R, 0), op(HB_OPK_R, 0)}, 1, 1, 1, 0, 0, 3, 0, 0);
    repeat (12) @(negedge clk);
    expect_counts(3, 7, "stuck-at cell");
    sequencer.clear_results();
    expect_counts(-1, 0, "after clear");

    // The fault on its wordline and the neighbor wordlines
    element(r0, 0, 0, 0, HB_AMODE_WL, 0, 2, 37, 0);
    element(r0, 0, 1, 0, HB_AMODE_NBR, 0, 1, 36, 0);
    element(r0, 0, 0, 0, HB_AMODE_NBR, 0, 1, 37, 0);
    repeat (12) @(negedge clk);
    expect_counts(3, 3, "wordline modes");
    sequencer.clear_results();
    g_lane[3].u_sram.stuck_on = 0;

    // Abort in the middle of an element, then the full element again
    element({21'd0, op(HB_OPK_RWC, 1)}, 0, 0, 0, 0, 0, 1, 0, 0, 300);
    element({21'd0, op(HB_OPK_RWC, 1)}, 0, 0, 0, 0, 0, 1, 0, 0);
    repeat (12) @(negedge clk);
    for (int lane = 0; lane < NM; lane++)
    check(lane_fail[lane], $sformatf("lane %0d sees the abort", lane));
    sequencer.clear_results();

    // Lanes outside the session echo the tag and stay quiet
    sched_lane_act = 8'b1010_0101;
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);
    element(r0, 0, 0, 0, 0, 0, 1, 0, 0);
    sched_lane_act = {NM{1'b1}};
    element(w0, 0, 1, 1, 0, 0, 1, 0, 0);
    element(r0, 0, 0, 0, 0, 0, 1, 0, 0);
    repeat (12) @(negedge clk);
    expect_counts(-1, 0, "partial session");

    // A logged run after one that left the log full: the lane joins the session while the
    // log still shows no free slot, START then empties the log, and the first read must find
    // every slot free. Clean reads give their credits back, so the element runs through.
    sched_lane_act = NM'(1);
    sequencer.seq_bc_run = 0;
    log_credit_free = 0;
    sequencer.seq_bc_log_en = 1;
    repeat (4) @(negedge clk);
    log_credit_free = HB_LS_COUNT_W'(HB_LOG_DEPTH);
    repeat (3) @(negedge clk);
    sequencer.seq_bc_run = 1;
    logged_done = 0;
    fork
      begin
        element(r0, 0, 0, 0, 0, 0, 1, 0, 0);
        logged_done = 1;
      end
      repeat (8 * int'(HB_MEM_DEPTH[15:0]) + 200) @(negedge clk);
    join_any
    disable fork;
    check(logged_done, "a logged element after the log was emptied runs to its end");
    sequencer.seq_bc_log_en = 0;
    sched_lane_act = {NM{1'b1}};

    // One log credit on the smaller lanes with return stages. A read decided in cycle 0 is in
    // the issue register in cycle 1, at the pins in cycle 1 + S and in the return registers
    // in cycle 1 + 2S + L, which give its credit back. The next read is decided one cycle
    // later, so every read follows the one before by 2 + 2S + L cycles.
    begin
      logic [NM-1:0] staged;
      for (int lane = 0; lane < NM; lane++) begin
        staged[lane] = HB_MEM_STAGES[16*lane+:16] > 0 && HB_MEM_DEPTH[16*lane+:16] <= 1024;
      end
      repeat (4) @(negedge clk);
      sched_lane_act = staged;
      sequencer.seq_bc_run = 0;
      log_credit_free = 1;
      sequencer.seq_bc_log_en = 1;
      repeat (4) @(negedge clk);
      sequencer.seq_bc_run = 1;
      gap_watch = 1;
      logged_done = 0;
      fork
        begin
          element(r0, 0, 0, 0, 0, 0, 1, 0, 0);
          logged_done = 1;
        end
        repeat (16 * 1024 + 200) @(negedge clk);
      join_any
      disable fork;
      gap_watch = 0;
      check(logged_done, "a logged element with one credit runs to its end");
      sequencer.seq_bc_log_en = 0;
      repeat (4) @(negedge clk);
      log_credit_free = HB_LS_COUNT_W'(HB_LOG_DEPTH);
      for (int lane = 0; lane < NM; lane++) begin
        int want;
        if (!staged[lane]) continue;
        want = 2 + 2 * int'(HB_MEM_STAGES[16*lane+:16]) + int'(HB_MEM_RLAT[16*lane+:16]);
        check(lane_read_gap_min(lane) == want && lane_read_gap_max(lane) == want, $sformatf(
              "one credit: lane %0d reads %0d to %0d cycles apart, expected %0d",
              lane,
              lane_read_gap_min(lane),
              lane_read_gap_max(lane),
              want
              ));
      end
      sched_lane_act = {NM{1'b1}};
      expect_counts(-1, 0, "one credit");
    end

    // A hammered read of a wordline with a stuck cell, with the analysis on. The fails come
    // once per cycle, so the queue backs up behind the step that takes the spare row and the
    // lanes hold for analysis credits in the middle of the repeats. The checker sees every
    // repeat issue exactly once, and each memory gets one fail per repeat.
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);
    sequencer.clear_results();
    stuck_all(1, 37, 5);
    seq_bc_bira_en = 1;
    start_analysis();
    begin
      int held_before[NM];
      int held_lanes;
      for (int lane = 0; lane < NM; lane++) held_before[lane] = lane_bira_hold_cycles(lane);
      element(r0, 0, 0, 0, HB_AMODE_WL, 0, 32, 37, 0);
      wait_analysis();
      for (int lane = 0; lane < NM; lane++) begin
        check(int'(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]) == 32, $sformatf(
              "hammered wordline with analysis: lane %0d count %0d, expected 32",
              lane,
              lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]
              ));
      end
      expect_spare_rows({NM{1'b1}}, "hammered wordline with analysis");
      held_lanes = 0;
      for (int lane = 0; lane < NM; lane++) begin
        $display("tb_lane: lane %0d held %0d reads for analysis credits in the hammer", lane,
                 lane_bira_hold_cycles(lane) - held_before[lane]);
        if (lane_bira_hold_cycles(lane) > held_before[lane]) held_lanes++;
      end
      check(held_lanes > 0, "no lane held for analysis credits in the hammer");
    end

    // The same pass in a logged session on memory 3 with three credits, each further credit
    // given back only while the lane is held, so the log hold also falls inside the repeats
    sequencer.clear_results();
    start_analysis();
    sched_lane_act = NM'(8);
    sequencer.seq_bc_run = 0;
    log_credit_free = 3;
    log_taking = 1;
    sequencer.seq_bc_log_en = 1;
    repeat (4) @(negedge clk);
    sequencer.seq_bc_run = 1;
    logged_done = 0;
    begin
      int held_before;
      held_before = g_lane[3].log_hold_cycles;
      fork
        begin
          element(r0, 0, 0, 0, HB_AMODE_WL, 0, 32, 37, 0);
          logged_done = 1;
        end
        forever begin
          @(negedge clk);
          if (g_lane[3].u_lane.agen_hold) begin
            log_credit_ret_p = 1;
            log_frees++;
            @(negedge clk);
            log_credit_ret_p = 0;
            repeat (6) @(negedge clk);
          end
        end
        repeat (5000) @(negedge clk);
      join_any
      disable fork;
      log_credit_ret_p = 0;
      check(logged_done, "a logged hammer with a fail per repeat runs to its end");
      check(g_lane[3].log_hold_cycles > held_before, "the logged hammer never held for a credit");
    end
    wait_analysis();
    sequencer.seq_bc_log_en = 0;
    repeat (4) @(negedge clk);
    log_taking = 0;
    log_fails = 0;
    log_frees = 0;
    log_credit_free = HB_LS_COUNT_W'(HB_LOG_DEPTH);
    expect_counts(3, 32, "logged hammer");
    expect_spare_rows(NM'(8), "logged hammer");
    sched_lane_act = {NM{1'b1}};
    seq_bc_bira_en = 0;
    stuck_all(0, 0, 0);

    // Two-port March on the checkerboard. The pairs change no cell and every read is clean,
    // and exactly the expected secondary accesses put both ports to work, on the two-port
    // lanes only.
    begin
      int both_before[NM];
      for (int lane = 0; lane < NM; lane++) both_before[lane] = lane_both_ports(lane);
      sequencer.clear_results();
      element({15'd0, op(HB_OPK_PAIR, 1), op(HB_OPK_PAIR, 0), op(HB_OPK_W, 0)}, 2, 0, 0, 0,
              HB_BG_CHECKER, 1, 0, 0, -1, 5'b00100);
      check_arrays(1, 0, 0);
      element({12'd0, op(HB_OPK_W, 1), op(HB_OPK_PAIR, 0), op(HB_OPK_PAIR, 1), op(HB_OPK_R, 0)},
              3, 0, 0, 0, HB_BG_CHECKER, 1, 0, 0, -1, 5'b00001);
      check_arrays(1, 0, 1);
      element({12'd0, op(HB_OPK_W, 0), op(HB_OPK_PAIR, 0), op(HB_OPK_PAIR, 1), op(HB_OPK_R, 1)},
              3, 0, 0, 0, HB_BG_CHECKER, 1, 0, 0, -1, 5'b11010);
      check_arrays(1, 0, 0);
      element({18'd0, op(HB_OPK_W, 1), op(HB_OPK_R, 0)}, 1, 1, 0, 0, HB_BG_CHECKER, 1, 0, 0);
      element({18'd0, op(HB_OPK_W, 0), op(HB_OPK_R, 1)}, 1, 1, 0, 0, HB_BG_CHECKER, 1, 0, 0);
      element(r0, 0, 0, 0, 0, HB_BG_CHECKER, 1, 0, 0);
      check_arrays(1, 0, 0);
      repeat (12) @(negedge clk);
      expect_counts(-1, 0, "two-port March on clean memories");
      for (int lane = 0; lane < NM; lane++) begin
        check(lane_both_ports(lane) - both_before[lane] == march_secondaries(lane), $sformatf(
              "two-port March: lane %0d used both ports in %0d cycles, expected %0d",
              lane,
              lane_both_ports(lane) - both_before[lane],
              march_secondaries(lane)
              ));
      end
    end

    // A stuck-at-1 cell read by form-1 pairs one row below it, which read the partner: a
    // two-port memory logs the partner's address with the pair's operation index and
    // analyzes the fail at the row that the write port wrote, while on a single-port memory
    // the pair is a plain write
    element(w0, 0, 0, 0, 0, 0, 1, 0, 0);
    sequencer.clear_results();
    stuck_all(1, 37, 5);
    seq_bc_bira_en = 1;
    start_analysis();
    element({18'd0, op(HB_OPK_PAIR, 1), op(HB_OPK_W, 0)}, 1, 0, 0, 0, 0, 1, 0, 0, -1, 5'b00001);
    wait_analysis();
    for (int lane = 0; lane < NM; lane++) skip_some[lane] = two_port(lane);
    expect_pair_fail(skip_some, 1, -1, "form-1 pair reading a stuck cell");

    // The same cell read by form-0 pairs, which write the partner one row up, where the
    // analysis of a two-port memory places the fail
    sequencer.clear_results();
    start_analysis();
    element({21'd0, op(HB_OPK_PAIR, 0)}, 0, 0, 0, 0, 0, 1, 0, 0, -1, 5'b00001);
    wait_analysis();
    expect_pair_fail({NM{1'b1}}, 0, 1, "form-0 pair reading a stuck cell");
    seq_bc_bira_en = 0;
    stuck_all(0, 0, 0);

    repeat (5) @(negedge clk);
    check(port_error_cycles == 0, $sformatf("%0d cycles with a port error", port_error_cycles));
    $display("tb_lane: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lane failed");
    $finish;
  end
endmodule

// Lane test of the in-field part on every memory of the build: transparent March C- words,
// the self-check reads, and the restore after an abort at random points, with the contents
// checked word by word against the memory before the test

`include "tb_lane_env.svh"

module tb_safe_lane;
  import tb_lane_env_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int MW = HB_MISR_W;

  logic clk = 0;
  logic rst_n = 0;
  logic [NM-1:0] sched_lane_act = 0;
  logic [NM-1:0] own_req = 0;
  logic [NM-1:0] own_gnt = 0;
  logic safe_check_p = 0;
  logic safe_restore_p = 0;
  logic [MW-1:0] safe_check_mask = 0;
  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  logic [NM-1:0] lane_window;
  logic [NM-1:0] lane_port_err_p;
  logic [NM-1:0] lane_fail;
  logic [NM-1:0] lane_sig_valid;
  logic [HB_DW_SUM-1:0] lane_sig_data;
  logic [NM-1:0] lane_restore_done_p;
  int cycle = 0;
  int port_errors = 0;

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
    if (rst_n && lane_port_err_p != 0) port_errors++;
  end

  // Words each lane sends to the signature, and restore times
  logic [MW-1:0] sent[NM][$];
  int restore_start;
  int restore_cycles[NM];

  always @(posedge clk) begin
    for (int lane = 0; lane < NM; lane++) begin
      if (lane_sig_valid[lane]) begin
        logic [MW-1:0] word;
        word = '0;
        for (int b = 0; b < HB_MEM_WIDTH[16*lane+:16]; b++) begin
          word[b] = lane_sig_data[HB_MEM_DOFF[16*lane+:16]+b];
        end
        sent[lane].push_back(word);
      end
      if (lane_restore_done_p[lane]) restore_cycles[lane] = cycle - restore_start;
    end
  end

  for (genvar lane = 0; lane < NM; lane++) begin : g_lane
    localparam int AW = HB_MEM_AW[16*lane+:16];
    localparam int DW = HB_MEM_WIDTH[16*lane+:16];
    localparam int DOFF = HB_MEM_DOFF[16*lane+:16];

    logic mem_ce;
    logic mem_we;
    logic [AW-1:0] mem_addr;
    logic [AW-1:0] mem_waddr;
    logic [DW-1:0] mem_wdata;
    logic [DW-1:0] mem_bmask;
    logic [DW-1:0] mem_rdata;
    logic [DW-1:0] fn_rdata;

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
        .seq_bc_order(1'b0),
        .seq_bc_amode(HB_AMODE_ALL),
        .seq_bc_bg(HB_BG_SOLID),
        .seq_bc_hammer(16'd1),
        .seq_bc_iter(16'd0),
        .seq_bc_skip(1'b0),
        .seq_bc_elem(sequencer.seq_bc_elem),
        .seq_bc_transparent(sequencer.seq_bc_transparent),
        .seq_bc_log_en(1'b0),
        .seq_bc_bira_en(1'b0),
        .sched_lane_act(sched_lane_act[lane]),
        .sched_bira_defer(1'b0),
        .sched_por_tm(1'b0),
        .own_req(own_req[lane]),
        .own_gnt(own_gnt[lane]),
        .sched_clr_p(1'b0),
        .sched_bira_clr_p(1'b0),
        .lane_tab_valid('0),
        .lane_tab_target('0),
        .log_credit_free('0),
        .log_credit_ret_p(1'b0),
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
        .lane_fail_count(),
        .lane_cmp_valid_s1(),
        .lane_cmp_fail_s1(),
        .lane_cmp_bits_s1(),
        .lane_cmp_addr_s1(),
        .lane_cmp_op_s1(),
        .lane_cmp_elem_s1(),
        .lane_cmp_iter_s1(),
        .lane_bira_busy(),
        .lane_bira_fail(),
        .lane_bira_unrep(),
        .lane_bira_new_valid(),
        .lane_bira_new_target(),
        .lane_bira_store_valid(),
        .lane_bira_store_row(),
        .lane_bira_store_bit(),
        .lane_log_hold(),
        .safe_check_p(safe_check_p),
        .safe_restore_p(safe_restore_p),
        .safe_check_mask(safe_check_mask[DW-1:0]),
        .lane_sig_valid(lane_sig_valid[lane]),
        .lane_sig_data(lane_sig_data[DOFF+:DW]),
        .lane_restore_done_p(lane_restore_done_p[lane]),
        .sched_spare_pass(2'd0),
        .sched_spare_clr_p(1'b0)
    );

    // Words at the pin address: one row per word and no scramble
    tb_lane_sram #(
        .LANE(lane),
        .TWO_PORT(HB_MEM_PORTS[16*lane+:16] == 2),
        .ROWS(HB_MEM_DEPTH[16*lane+:16]),
        .CMUX(1),
        .AW(AW),
        .DW(DW),
        .RLAT(HB_MEM_RLAT[16*lane+:16]),
        .CE_POL(HB_MEM_CE_POL[16*lane+:16]),
        .WE_POL(HB_MEM_WE_POL[16*lane+:16]),
        .MASK_POL(HB_MEM_MASK_POL[16*lane+:16])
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

  // Memory constants
  function automatic int depth_of(int lane);
    return int'(HB_MEM_DEPTH[16*lane+:16]);
  endfunction

  function automatic int width_of(int lane);
    return int'(HB_MEM_WIDTH[16*lane+:16]);
  endfunction

  // Pin address of position n of an up element, row-fast, by the table's scramble
  function automatic int up_address(int lane, int n);
    int cmux;
    int row;
    int col;
    int caw;
    int phys;
    int pin;
    logic [63:0] perm;
    logic [15:0] inv;
    cmux = int'(HB_MEM_CMUX[16*lane+:16]);
    caw  = int'(HB_MEM_CAW[16*lane+:16]);
    perm = HB_MEM_APERM[64*lane+:64];
    inv  = HB_MEM_AINV[16*lane+:16];
    row  = n / cmux;
    col  = n % cmux;
    phys = (row << caw) | col;
    pin  = 0;
    for (int k = 0; k < int'(HB_MEM_AW[16*lane+:16]); k++) begin
      pin |= (((phys >> int'(perm[4*k+:4])) & 1) ^ int'(inv[k])) << k;
    end
    return pin;
  endfunction

  task automatic fill_all();
    g_lane[0].u_sram.fill();
    g_lane[1].u_sram.fill();
    g_lane[2].u_sram.fill();
    g_lane[3].u_sram.fill();
    g_lane[4].u_sram.fill();
    g_lane[5].u_sram.fill();
    g_lane[6].u_sram.fill();
    g_lane[7].u_sram.fill();
  endtask

  task automatic census_of(int lane, output int complemented, output int broken);
    case (lane)
      0: g_lane[0].u_sram.census(complemented, broken);
      1: g_lane[1].u_sram.census(complemented, broken);
      2: g_lane[2].u_sram.census(complemented, broken);
      3: g_lane[3].u_sram.census(complemented, broken);
      4: g_lane[4].u_sram.census(complemented, broken);
      5: g_lane[5].u_sram.census(complemented, broken);
      6: g_lane[6].u_sram.census(complemented, broken);
      default: g_lane[7].u_sram.census(complemented, broken);
    endcase
  endtask

  function automatic logic [MW-1:0] original_of(int lane, int address);
    case (lane)
      0: return MW'(g_lane[0].u_sram.word_at(address));
      1: return MW'(g_lane[1].u_sram.word_at(address));
      2: return MW'(g_lane[2].u_sram.word_at(address));
      3: return MW'(g_lane[3].u_sram.word_at(address));
      4: return MW'(g_lane[4].u_sram.word_at(address));
      5: return MW'(g_lane[5].u_sram.word_at(address));
      6: return MW'(g_lane[6].u_sram.word_at(address));
      default: return MW'(g_lane[7].u_sram.word_at(address));
    endcase
  endfunction

  // Sequencer stand-in for one element of transparent March C-. With abort_after set, the
  // abort rises that many cycles after the start and stays up until every lane is idle.
  task automatic element(int index, int abort_after);
    logic [2:0] code;
    code = (index == 0 || index == 5) ? {HB_OPK_R, 1'b0} :
        {HB_OPK_RWC, 1'((index == 2) || (index == 4))};
    sequencer.start({21'd0, code}, 0, (index == 3) || (index == 4), 0, HB_AMODE_ALL, HB_BG_SOLID, 1,
                    0, '0, index, sequencer.SCRAMBLE_OPS | sequencer.SCRAMBLE_DIR);
    sequencer.barrier(abort_after);
  endtask

  task automatic stop_all();
    sequencer.seq_bc_abort = 1;
    repeat (4) @(negedge clk);
    while (!(&lane_idle)) @(negedge clk);
    sequencer.seq_bc_abort = 0;
    @(negedge clk);
  endtask

  // Expected words of element e at position n of its own order
  function automatic logic [MW-1:0] expected_word(int lane, int e, int n);
    int depth;
    int address;
    logic [MW-1:0] ones;
    depth = depth_of(lane);
    ones = ~({MW{1'b1}} << width_of(lane));
    address = up_address(lane, (e == 3 || e == 4) ? depth - 1 - n : n);
    return original_of(lane, address) ^ ((e == 2 || e == 4) ? ones : '0);
  endfunction

  task automatic one_trial(int trial, int cut_elem, int abort_after, bit selfcheck);
    int bit_index[NM];
    int restored [NM];
    int broken;
    int max_over;
    fill_all();
    for (int lane = 0; lane < NM; lane++) sent[lane].delete();

    // Transparent mode and the windows, as the scheduler and the owners give them
    @(negedge clk);
    sequencer.seq_bc_transparent = 1;
    sched_lane_act = '1;
    own_req = '1;
    @(negedge clk);
    own_gnt = '1;
    repeat (3) @(negedge clk);

    if (selfcheck) begin
      int b;
      b = $urandom_range(7, 0);
      safe_check_mask = MW'(1) << b;
      safe_check_p = 1;
      @(negedge clk);
      safe_check_p = 0;
      repeat (20) @(negedge clk);
      for (int lane = 0; lane < NM; lane++) begin
        check(sent[lane].size() == 2, $sformatf(
              "trial %0d lane %0d: %0d self-check words", trial, lane, sent[lane].size()));
        if (sent[lane].size() == 2) begin
          check(sent[lane][0] == original_of(lane, up_address(lane, 0)), $sformatf(
                "trial %0d lane %0d: first self-check word is the word at physical (0, 0)",
                trial,
                lane
                ));
          check(sent[lane][1] == safe_check_mask, $sformatf(
                "trial %0d lane %0d: comparator reports bit %0d only, got %h",
                trial,
                lane,
                b,
                sent[lane][1]
                ));
        end
        sent[lane].delete();
      end
    end

    // The march up to the cut
    sequencer.seq_bc_run = 1;
    for (int e = 0; e < 6 && e <= cut_elem; e++) element(e, (e == cut_elem) ? abort_after : -1);
    if (abort_after < 0) stop_all();
    sequencer.seq_bc_abort = 0;
    sequencer.seq_bc_run   = 0;
    repeat (10) @(negedge clk);

    // Words sent so far follow the element order of the specification
    for (int lane = 0; lane < NM; lane++) begin
      int bad;
      int position;
      bad = 0;
      position = 0;
      for (int e = 0; e < 6 && position < sent[lane].size(); e++) begin
        for (int n = 0; n < depth_of(lane) && position < sent[lane].size(); n++) begin
          if (sent[lane][position] != expected_word(lane, e, n)) bad++;
          position++;
        end
      end
      check(bad == 0, $sformatf(
            "trial %0d lane %0d: %0d of %0d words differ from the contents",
            trial,
            lane,
            bad,
            sent[lane].size()
            ));
    end

    // The restore puts every complemented word back
    for (int lane = 0; lane < NM; lane++) begin
      census_of(lane, restored[lane], broken);
      check(broken == 0, $sformatf(
            "trial %0d lane %0d: %0d words neither original nor complemented", trial, lane, broken
            ));
      restore_cycles[lane] = -1;
    end
    @(negedge clk);
    restore_start  = cycle;
    safe_restore_p = 1;
    @(negedge clk);
    safe_restore_p = 0;
    for (int waited = 0; waited < 2 * depth_of(0) + 200; waited++) begin
      bit all_done;
      all_done = 1;
      for (int lane = 0; lane < NM; lane++) if (restore_cycles[lane] < 0) all_done = 0;
      if (all_done) break;
      @(negedge clk);
    end
    max_over = 0;
    for (int lane = 0; lane < NM; lane++) begin
      int left;
      census_of(lane, left, broken);
      check(restore_cycles[lane] >= 0, $sformatf("trial %0d lane %0d: restore done", trial, lane));
      check(left == 0 && broken == 0, $sformatf(
            "trial %0d lane %0d: %0d words still complemented after restoring %0d",
            trial,
            lane,
            left,
            restored[lane]
            ));
      check(restore_cycles[lane] <= 2 * restored[lane] + 16, $sformatf(
            "trial %0d lane %0d: restore of %0d words took %0d cycles",
            trial,
            lane,
            restored[lane],
            restore_cycles[lane]
            ));
      if (restore_cycles[lane] - 2 * restored[lane] > max_over)
        max_over = restore_cycles[lane] - 2 * restored[lane];
    end
    $display("trial %0d: cut in element %0d after %0d cycles, restore overhead at most %0d cycles",
             trial, cut_elem, abort_after, max_over);

    // The owners take the memories back, and the mode falls
    own_req = '0;
    own_gnt = '0;
    sequencer.seq_bc_transparent = 0;
    repeat (4) @(negedge clk);
    check(lane_fail == '0, $sformatf("trial %0d: no fail counted", trial));
  endtask

  initial begin
    bench = "tb_safe_lane";
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // Cuts inside every element, right after its start, after it (between two elements),
    // and after the whole march
    for (int e = 0; e < 6; e++) begin
      one_trial(3 * e, e, $urandom_range(3 * depth_of(0), 3), e[0]);
      one_trial(3 * e + 1, e, 1, !e[0]);
      one_trial(3 * e + 2, e, -1, e[0]);
    end
    one_trial(18, 6, -1, 1'b1);
    for (int trial = 19; trial < 31; trial++) begin
      one_trial(trial, $urandom_range(5, 0), $urandom_range(400, 1), $urandom_range(1, 0));
    end
    check(port_errors == 0, "no operation dropped at a port");

    $display("tb_safe_lane: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_safe_lane failed");
    $finish;
  end

endmodule

// Unit test of the march sequencer against behavioral lanes

// The testbench widens element fields into int everywhere, so zero extension is intended
/* verilator lint_off WIDTHEXPAND */
module tb_seq;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int RUN_TIMEOUT = 200000;
  localparam int LANE_LEN_MAX = 8;
  localparam int LANE_DRAIN_MAX = 6;
  localparam int START_BUDGET = 3;
  localparam int BARRIER_BUDGET = 3;
  localparam int DONE_BUDGET = 4;
  localparam int PAUSE_SLACK = 4;

  typedef struct {
    int elem;
    logic [23:0] ops;
    logic [HB_PAIR_W-1:0] pair;
    int nops;
    bit dir;
    bit order;
    int amode;
    int bg;
    int hammer;
    int iter;
    logic [NM-1:0] skip;
    longint pause;
  } elem_t;

  typedef struct {
    int elem;
    logic [23:0] ops;
    logic [HB_PAIR_W-1:0] pair;
    int nops;
    bit dir;
    bit order;
    int amode;
    int bg;
    int hammer;
    int iter;
    logic [NM-1:0] skip;
    bit log_en;
    bit bira_en;
    int cycle;
    int match_cycle;
    int drain_cycle;
    int progress;
  } seen_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic sched_seq_start_p = 1'b0;
  logic [HB_RUN_ALG_W-1:0] sched_seq_alg = '0;
  logic [HB_PROG_AW-1:0] sched_seq_ustart = '0;
  logic sched_seq_abort = 1'b0;
  logic sched_seq_transparent = 1'b0;
  logic sched_log_en = 1'b0;
  logic sched_bira_en = 1'b0;
  logic [NM-1:0] sched_lane_act = '0;
  logic acc_win_rd = 1'b0;
  logic acc_win_wr = 1'b0;
  logic [HB_REG_AW-1:0] acc_win_addr = '0;
  logic [31:0] acc_win_wdata = '0;
  logic [3:0] acc_win_strb = '0;
  wire [31:0] seq_win_rdata;
  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  wire seq_busy;
  wire seq_done_p;
  wire seq_aborted;
  wire seq_err_prog_p;
  wire seq_progress;
  wire [HB_PROG_AW-1:0] seq_cur_elem;
  wire seq_bc_start;
  wire seq_bc_tag;
  wire seq_bc_run;
  wire seq_bc_abort;
  wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  wire [HB_PAIR_W-1:0] seq_bc_pair;
  wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  wire seq_bc_dir;
  wire seq_bc_order;
  wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  wire [HB_EL_BG_W-1:0] seq_bc_bg;
  wire [15:0] seq_bc_hammer;
  wire [15:0] seq_bc_iter;
  wire [NM-1:0] seq_bc_skip;
  wire [HB_PROG_AW-1:0] seq_bc_elem;
  wire seq_bc_transparent;
  wire seq_bc_log_en;
  wire seq_bc_bira_en;

  hb_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_seq_start_p(sched_seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(sched_seq_abort),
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
      .seq_bc_pair(seq_bc_pair),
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

  // Second copy of the ROM, read directly for the word check of the two-port March
  logic [HB_PROG_AW-1:0] rom_index = '0;
  wire [HB_EL_W-1:0] rom_elem;

  hb_seq_rom u_rom_probe (
      .rom_alg  (HB_ALG_TWOPORT),
      .rom_index(rom_index),
      .rom_elem (rom_elem)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Memory bounds from the build table
  function automatic int mem_rows(int lane);
    return int'(HB_MEM_ROWS[16*lane+:16]);
  endfunction

  function automatic int mem_wbg(int lane);
    return int'(HB_MEM_WBG[16*lane+:16]);
  endfunction

  function automatic int max_rows(logic [NM-1:0] act);
    int result = 0;
    for (int lane = 0; lane < NM; lane++)
    if (act[lane] && mem_rows(lane) > result) result = mem_rows(lane);
    return result;
  endfunction

  function automatic int max_wbg(logic [NM-1:0] act);
    int result = 0;
    for (int lane = 0; lane < NM; lane++)
    if (act[lane] && mem_wbg(lane) > result) result = mem_wbg(lane);
    return result;
  endfunction

  // Cycle count
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Behavioral lanes: one input register, then one operation per cycle for a random
  // length, the tag with the last issue, and idle a random drain time later
  logic in_start;
  logic in_tag;
  logic in_abort;
  logic [NM-1:0] in_skip;
  int remaining[NM];
  int last_issue[NM];
  int drain[NM];
  bit pending_tag[NM];
  int lane_len_max = LANE_LEN_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_start <= 1'b0;
      in_tag <= 1'b0;
      in_abort <= 1'b0;
      in_skip <= '0;
      lane_tag <= '0;
      lane_idle <= '1;
      for (int lane = 0; lane < NM; lane++) begin
        remaining[lane] = 0;
        last_issue[lane] = 0;
        drain[lane] = 0;
        pending_tag[lane] = 1'b0;
      end
    end else begin
      in_start <= seq_bc_start;
      in_tag   <= seq_bc_tag;
      in_abort <= seq_bc_abort;
      in_skip  <= seq_bc_skip;
      for (int lane = 0; lane < NM; lane++) begin
        if (in_start) begin
          if (!sched_lane_act[lane] || in_skip[lane]) begin
            lane_tag[lane] <= in_tag;
          end else begin
            remaining[lane] = 1 + $urandom_range(lane_len_max - 1);
            drain[lane] = $urandom_range(LANE_DRAIN_MAX);
            pending_tag[lane] = in_tag;
          end
        end else if (remaining[lane] > 0) begin
          if (in_abort) begin
            remaining[lane] = 0;
          end else begin
            remaining[lane]--;
            last_issue[lane] = cycle;
          end
          if (remaining[lane] == 0) lane_tag[lane] <= pending_tag[lane];
        end
        lane_idle[lane] <= (remaining[lane] == 0) && (cycle - last_issue[lane] >= drain[lane]);
      end
    end
  end

  // Broadcast monitor, sampled in the middle of each cycle
  seen_t seen[$];
  int start_cycle;
  int done_cycle;
  int match_cycle;
  int drain_cycle;
  int progress_cycles;
  bit done_err;
  bit done_aborted;
  int done_elem;
  int abort_cycle;
  bit monitor_on = 1'b0;
  bit bc_while_idle = 1'b0;
  int enables_while_idle = 0;
  bit abort_lost = 1'b0;
  int aborts_landed = 0;

  always @(negedge clk) begin
    bit all_match;
    bit all_idle;
    all_match = &(lane_tag ~^{NM{seq_bc_tag}});
    all_idle  = &lane_idle;
    if (sched_seq_start_p && !seq_busy) begin
      seen.delete();
      start_cycle = cycle;
      done_cycle = -1;
      match_cycle = -1;
      drain_cycle = -1;
      progress_cycles = 0;
      monitor_on = 1'b1;
    end
    if (seq_bc_start && !seq_busy) bc_while_idle = 1'b1;
    if (!seq_busy && (seq_bc_log_en || seq_bc_bira_en)) enables_while_idle++;
    if (seq_bc_start) begin
      seen_t item;
      item.elem = seq_bc_elem;
      item.ops = seq_bc_ops;
      item.pair = seq_bc_pair;
      item.nops = seq_bc_nops;
      item.dir = seq_bc_dir;
      item.order = seq_bc_order;
      item.amode = seq_bc_amode;
      item.bg = seq_bc_bg;
      item.hammer = seq_bc_hammer;
      item.iter = seq_bc_iter;
      item.skip = seq_bc_skip;
      item.log_en = seq_bc_log_en;
      item.bira_en = seq_bc_bira_en;
      item.cycle = cycle;
      item.match_cycle = match_cycle;
      item.drain_cycle = drain_cycle;
      item.progress = progress_cycles;
      seen.push_back(item);
      match_cycle = -1;
      drain_cycle = -1;
      progress_cycles = 0;
    end else if (monitor_on) begin
      if (all_match && match_cycle < 0) match_cycle = cycle;
      if (all_match && all_idle && drain_cycle < 0) drain_cycle = cycle;
      if (seq_progress) progress_cycles++;
    end
    if (abort_cycle >= 0 && cycle > abort_cycle + 1 && seq_busy && !seq_done_p && !seq_bc_abort)
      abort_lost = 1'b1;
    if (seq_done_p && monitor_on) begin
      done_cycle = cycle;
      done_err = seq_err_prog_p;
      done_aborted = seq_aborted;
      done_elem = seq_cur_elem;
      monitor_on = 1'b0;
    end
  end

  // Window bus read data is zero except in the cycle after a read of a window
  bit win_rd_prev = 1'b0;
  bit win_idle_nonzero = 1'b0;

  always @(negedge clk) begin
    if (!win_rd_prev && seq_win_rdata != 32'd0) win_idle_nonzero = 1'b1;
    win_rd_prev = acc_win_rd;
  end

  // Window bus
  task automatic win_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    @(negedge clk);
    acc_win_wr = 1'b1;
    acc_win_addr = addr;
    acc_win_wdata = data;
    acc_win_strb = strb;
    @(negedge clk);
    acc_win_wr   = 1'b0;
    acc_win_strb = 4'h0;
  endtask

  task automatic win_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    acc_win_rd   = 1'b1;
    acc_win_addr = addr;
    @(negedge clk);
    acc_win_rd = 1'b0;
    data = seq_win_rdata;
  endtask

  // Shadow of the parameter table, from the reset values of the register map
  logic [31:0] param[HB_PARAM_DEPTH];
  logic [63:0] prog [ HB_PROG_DEPTH];

  task automatic param_write(input int entry, input logic [31:0] value);
    win_write(HB_REG_PARAM + 12'(4 * entry), value);
    if (entry != 0) param[entry] = value;
  endtask

  task automatic prog_write(input int index, input logic [63:0] value);
    win_write(HB_REG_PROG + 12'(8 * index), value[31:0]);
    win_write(HB_REG_PROG + 12'(8 * index + 4), value[63:32]);
    prog[index] = value;
  endtask

  // Element words, built from the field table of the element format
  function automatic logic [63:0] element(
      string ops, bit dir = 0, int amode = 0, bit last = 0, int bg = 0, bit isel = 0, bit loop = 0,
      bit lvl = 0, int lstart = 0, int lcount = 0, int pause = 0, int hammer = 0, int prow = 0,
      bit pcol = 0, bit ppol = 0, bit spol = 0);
    logic [63:0] word = '0;
    int count = 0;
    for (int pos = 0; pos + 1 < ops.len(); pos += 3) begin
      logic [2:0] code;
      byte letter = ops.getc(pos);
      code[2:1] = (letter == "w") ? 2'd0 : (letter == "r") ? 2'd1 : (letter == "c") ? 2'd2 : 2'd3;
      code[0] = ops.getc(pos + 1) == "1";
      word[3*count+:3] = code;
      count++;
    end
    word[26:24] = 3'(count - 1);
    word[27] = dir;
    word[30:29] = 2'(amode);
    word[31] = last;
    word[35:32] = 4'(bg);
    word[36] = isel;
    word[37] = loop;
    word[38] = lvl;
    word[44:39] = 6'(lstart);
    word[48:45] = 4'(lcount);
    word[52:49] = 4'(pause);
    word[56:53] = 4'(hammer);
    word[58:57] = 2'(prow);
    word[59] = pcol;
    word[60] = ppol;
    word[61] = spol;
    word[63] = ^word[62:0];
    return word;
  endfunction

  function automatic logic [63:0] with_parity(logic [63:0] word);
    word[63] = ^word[62:0];
    return word;
  endfunction

  // Reference interpreter of a stored program, written from the programs section
  function automatic bit elem_legal(logic [63:0] word, int index);
    bit npsf = word[35:32] == 4'd5 || word[35:32] == 4'd6;
    if (^word) return 0;
    for (int op = 0; op <= int'(word[26:24]); op++) if (npsf && word[3*op+1+:2] == 2'd3) return 0;
    if (word[30:29] == 2'd3) return 0;
    if (word[35:32] > 4'd6) return 0;
    if (word[58:57] == 2'd3) return 0;
    if (word[62]) return 0;
    if (word[37] && int'(word[44:39]) > index) return 0;
    if (index == HB_PROG_DEPTH - 1 && !word[31]) return 0;
    return 1;
  endfunction

  function automatic int bound_code(int lcount);
    return (lcount == 14) ? 1 : (lcount == 15) ? 2 : 0;
  endfunction

  // Lanes whose own bound of this kind is at most the iteration
  function automatic logic [NM-1:0] past_bound(int kind, int iter);
    logic [NM-1:0] mask;
    for (int lane = 0; lane < NM; lane++) begin
      mask[lane] = (kind == 1 && iter >= mem_rows(lane)) || (kind == 2 && iter >= mem_wbg(lane));
    end
    return mask;
  endfunction

  function automatic int hammer_of(int entry);
    return (param[entry][15:0] == 16'd0) ? 1 : int'(param[entry][15:0]);
  endfunction

  function automatic void interpret(input int start, input logic [NM-1:0] act, ref elem_t want[$],
                                    output int error_elem);
    int index = start;
    int iter[2] = '{0, 0};
    int bound[2] = '{0, 0};
    int steps = 0;
    want.delete();
    error_elem = -1;
    while (steps < 100000) begin
      logic [63:0] word = prog[index];
      elem_t item;
      bit again = 0;
      steps++;
      if (!elem_legal(word, index)) begin
        error_elem = index;
        return;
      end
      item.elem = index;
      item.ops = word[23:0];
      item.pair = {word[61], word[60], word[59], word[58:57]};
      item.nops = word[26:24];
      item.dir = word[27];
      item.order = word[28];
      item.amode = word[30:29];
      item.bg = word[35:32];
      item.iter = iter[word[36]];
      item.skip = past_bound(bound[0], iter[0]) | past_bound(bound[1], iter[1]);
      item.hammer = hammer_of(word[56:53]);
      item.pause = param[word[52:49]];
      want.push_back(item);
      if (word[37]) begin
        int count;
        int lcount = word[48:45];
        count = (lcount == 14) ?
            max_rows(act) : (lcount == 15) ? max_wbg(act) : int'(param[lcount][15:0]);
        if (iter[word[38]] + 1 < count) begin
          iter[word[38]]++;
          bound[word[38]] = bound_code(lcount);
          again = 1;
        end else begin
          iter[word[38]]  = 0;
          bound[word[38]] = 0;
        end
      end
      if (again) index = word[44:39];
      else if (word[31]) return;
      else index++;
    end
    $fatal(1, "reference interpreter did not terminate");
  endfunction

  // Built-in element lists as given in the algorithm table: A either order, U up, D down,
  // c for a read-then-write-complement and p for a pair
  function automatic void table_list(string text, ref elem_t want[$]);
    int pos = 0;
    want.delete();
    while (pos < text.len()) begin
      elem_t item;
      int count = 0;
      item.elem = want.size();
      item.ops = '0;
      item.pair = '0;
      item.dir = text.getc(pos) == "D";
      item.order = 0;
      item.amode = 0;
      item.bg = 0;
      item.hammer = 1;
      item.iter = 0;
      item.skip = '0;
      item.pause = 0;
      pos += 2;
      while (text.getc(
          pos
      ) != ")") begin
        item.ops[3*count+2] = text.getc(pos) == "c" || text.getc(pos) == "p";
        item.ops[3*count+1] = text.getc(pos) == "r" || text.getc(pos) == "p";
        item.ops[3*count]   = text.getc(pos + 1) == "1";
        count++;
        pos += 2;
        if (text.getc(pos) == ",") pos++;
      end
      item.nops = count - 1;
      want.push_back(item);
      pos += 2;
    end
  endfunction

  function automatic elem_t single(int elem, string op, int amode, int iter, logic [NM-1:0] skip,
                                   int hammer);
    elem_t item;
    item.elem = elem;
    item.ops = {21'd0, 1'b0, op.getc(0) == "r", op.getc(1) == "1"};
    item.pair = '0;
    item.nops = 0;
    item.dir = 0;
    item.order = 0;
    item.amode = amode;
    item.bg = 0;
    item.hammer = hammer;
    item.iter = iter;
    item.skip = skip;
    item.pause = 0;
    return item;
  endfunction

  // Wordline disturb: w1 and r1 over everything, then per wordline t WL(w0), WL(r0)
  // hammered PARAM[2] times, WL(w1), NBR(r1), then r1 over everything
  function automatic void disturb_list(int rows, ref elem_t want[$]);
    want.delete();
    want.push_back(single(0, "w1", 0, 0, 0, 1));
    want.push_back(single(1, "r1", 0, 0, 0, 1));
    for (int t = 0; t < rows; t++) begin
      want.push_back(single(2, "w0", 1, t, past_bound(1, t), 1));
      want.push_back(single(3, "r0", 1, t, past_bound(1, t), hammer_of(2)));
      want.push_back(single(4, "w1", 1, t, past_bound(1, t), 1));
      want.push_back(single(5, "r1", 2, t, past_bound(1, t), 1));
    end
    want.push_back(single(6, "r1", 0, 0, 0, 1));
  endfunction

  // Procedure II: w0 over everything, then PARAM[1] pattern steps of w0 and r0,w1,r1,w0,r0
  // on the set A background, then the same on the set B background
  function automatic elem_t npsf_item(int elem, logic [23:0] ops, int nops, int bg, int iter);
    elem_t item;
    item = single(elem, "w0", 0, iter, 0, 1);
    item.ops = ops;
    item.nops = nops;
    item.bg = bg;
    return item;
  endfunction

  function automatic void npsf_list(ref elem_t want[$]);
    logic [23:0] base_ops;
    int steps;
    base_ops = {9'd0, 3'b010, 3'b000, 3'b011, 3'b001, 3'b010};
    steps = (param[1][15:0] == 16'd0) ? 1 : int'(param[1][15:0]);
    want.delete();
    want.push_back(single(0, "w0", 0, 0, 0, 1));
    for (int set = 0; set < 2; set++) begin
      for (int step = 0; step < steps; step++) begin
        want.push_back(npsf_item(1 + 2 * set, 24'd0, 0, 5 + set, step));
        want.push_back(npsf_item(2 + 2 * set, base_ops, 4, 5 + set, step));
      end
    end
  endfunction

  // One run: start, optional abort, wait for done, compare the stream
  task automatic run_check(input string name, input int alg, input int ustart,
                           input logic [NM-1:0] act, ref elem_t want[$], input int error_elem = -1,
                           input int abort_after = -1);
    int waited = 0;
    int limit;
    bit prefix_ok = 1;
    bit timing_ok = 1;
    bit drain_ok;
    @(negedge clk);
    sched_lane_act = act;
    sched_seq_alg = 5'(alg);
    sched_seq_ustart = 6'(ustart);
    sched_seq_start_p = 1'b1;
    abort_cycle = -1;
    abort_lost = 1'b0;
    @(negedge clk);
    sched_seq_start_p = 1'b0;
    while (monitor_on && waited < RUN_TIMEOUT) begin
      if (abort_after >= 0 && waited == abort_after && !seq_done_p) begin
        sched_seq_abort = 1'b1;
        abort_cycle = cycle;
      end
      @(negedge clk);
      waited++;
    end
    sched_seq_abort = 1'b0;
    check(!monitor_on, {name, ": run finished"});
    if (monitor_on) return;

    // An abort that came after the end leaves a complete run
    if (abort_cycle < 0) abort_after = -1;
    else aborts_landed++;

    // Element stream
    limit = want.size();
    if (abort_after < 0) begin
      check(seen.size() == want.size(), $sformatf(
            "%s: %0d elements broadcast, %0d expected", name, seen.size(), want.size()));
    end else begin
      check(seen.size() <= want.size(), {name, ": abort left a prefix of the program"});
      if (seen.size() < limit) limit = seen.size();
    end
    for (int k = 0; k < limit && k < seen.size(); k++) begin
      if (seen[k].elem != want[k].elem || seen[k].ops != want[k].ops ||
          seen[k].pair != want[k].pair ||
          seen[k].nops != want[k].nops || seen[k].dir != want[k].dir ||
          seen[k].order != want[k].order || seen[k].amode != want[k].amode ||
          seen[k].bg != want[k].bg || seen[k].hammer != want[k].hammer ||
          seen[k].iter != want[k].iter || seen[k].skip != want[k].skip) begin
        if (prefix_ok) begin
          $display(
              "  %s element %0d: seen elem %0d ops %h pair %b nops %0d dir %0d amode %0d bg %0d hammer %0d iter %0d skip %h",
              name, k, seen[k].elem, seen[k].ops, seen[k].pair, seen[k].nops, seen[k].dir,
              seen[k].amode, seen[k].bg, seen[k].hammer, seen[k].iter, seen[k].skip);
          $display(
              "  %s element %0d: want elem %0d ops %h pair %b nops %0d dir %0d amode %0d bg %0d hammer %0d iter %0d skip %h",
              name, k, want[k].elem, want[k].ops, want[k].pair, want[k].nops, want[k].dir,
              want[k].amode, want[k].bg, want[k].hammer, want[k].iter, want[k].skip);
        end
        prefix_ok = 0;
      end
    end
    check(prefix_ok, {name, ": element and pair fields, iterations, skip masks and hammer counts"});

    // Timing: start to the first element, barrier to the next start, pauses
    for (int k = 0; k < seen.size(); k++) begin
      longint pause = want[k].pause;
      int gap;
      if (k == 0) begin
        gap = seen[k].cycle - start_cycle;
        if (gap > START_BUDGET + pause || gap < pause || seen[k].progress < pause) begin
          $display("  %s: first element %0d cycles after the start, pause %0d", name, gap, pause);
          timing_ok = 0;
        end
      end else if (pause == 0) begin
        gap = seen[k].cycle - seen[k].match_cycle;
        if (seen[k].match_cycle < 0 || gap > BARRIER_BUDGET) begin
          $display("  %s: element %0d started %0d cycles after the barrier", name, k, gap);
          timing_ok = 0;
        end
      end else begin
        gap = seen[k].cycle - seen[k].drain_cycle;
        if (seen[k].drain_cycle < 0 || gap < pause || gap > pause + PAUSE_SLACK ||
            seen[k].progress < pause) begin
          $display("  %s: element %0d started %0d cycles after the drain, pause %0d, progress %0d",
                   name, k, gap, pause, seen[k].progress);
          timing_ok = 0;
        end
      end
    end
    check(timing_ok, {name, ": start, barrier and pause timing"});

    // End of the run
    drain_ok = drain_cycle >= 0 && done_cycle > drain_cycle &&
        done_cycle - drain_cycle <= DONE_BUDGET;
    if (abort_cycle >= 0 && drain_cycle >= 0 && drain_cycle < abort_cycle) begin
      drain_ok = done_cycle > abort_cycle && done_cycle - abort_cycle <= DONE_BUDGET;
    end
    check(drain_ok, $sformatf(
          "%s: done %0d cycles after every lane drained", name, done_cycle - drain_cycle));
    if (abort_after >= 0) begin
      bit late = 0;
      foreach (seen[k]) if (seen[k].cycle > abort_cycle) late = 1;
      check(!late, {name, ": no element broadcast after the abort"});
      check(done_aborted, {name, ": run reports aborted"});
      check(!abort_lost, {name, ": abort broadcast until the end of the run"});
    end else begin
      check(!done_aborted, {name, ": run not aborted"});
      check(done_err == (error_elem >= 0), {name, ": program error flag"});
      if (error_elem >= 0) check(done_elem == error_elem, {name, ": failing element reported"});
    end
    @(negedge clk);
    check(!seq_busy && !seq_bc_run && !seq_bc_abort, {name, ": idle after done"});
  endtask

  // Lane masks
  function automatic logic [NM-1:0] lanes_upto_rows(int rows);
    logic [NM-1:0] act = '0;
    for (int lane = 0; lane < NM; lane++) act[lane] = mem_rows(lane) <= rows;
    return act;
  endfunction

  function automatic logic [NM-1:0] lanes_upto_words(int words);
    logic [NM-1:0] act = '0;
    for (int lane = 0; lane < NM; lane++)
    act[lane] = mem_rows(lane) * int'(HB_MEM_CMUX[16*lane+:16]) <= words;
    return act;
  endfunction

  function automatic logic [NM-1:0] random_lanes();
    logic [NM-1:0] act;
    for (int lane = 0; lane < NM; lane++) act[lane] = 1'($urandom_range(1));
    if (act == '0) act[0] = 1'b1;
    return act;
  endfunction

  function automatic logic [NM-1:0] random_lane();
    return 1 << $urandom_range(NM - 1, 0);
  endfunction

  // Window tests
  task automatic test_window();
    logic [31:0] data;
    bit reset_ok = 1;
    win_read(HB_REG_PARAM, data);
    check(data == 32'd0, "PARAM[0] resets to 0");
    win_read(HB_REG_PARAM + 12'd4, data);
    check(data == 32'd16, "PARAM[1] resets to 16");
    win_read(HB_REG_PARAM + 12'd8, data);
    check(data == 32'd1024, "PARAM[2] resets to 1024");
    for (int entry = 3; entry < HB_PARAM_DEPTH; entry++) begin
      win_read(HB_REG_PARAM + 12'(4 * entry), data);
      if (data !== 32'd0) reset_ok = 0;
    end
    check(reset_ok, "PARAM[3..15] reset to 0");
    reset_ok = 1;
    for (int index = 0; index < HB_PROG_DEPTH; index++) begin
      win_read(HB_REG_PROG + 12'(8 * index), data);
      if (data !== 32'd0) reset_ok = 0;
      win_read(HB_REG_PROG + 12'(8 * index + 4), data);
      if (data !== 32'd0) reset_ok = 0;
    end
    check(reset_ok, "PROG reads 0 after reset");

    win_write(HB_REG_PARAM, 32'hDEAD_BEEF);
    win_read(HB_REG_PARAM, data);
    check(data == 32'd0, "PARAM[0] ignores writes");
    param_write(5, 32'h1234_5678);
    win_read(HB_REG_PARAM + 12'd20, data);
    check(data == 32'h1234_5678, "PARAM[5] write and read");
    win_write(HB_REG_PARAM + 12'd20, 32'hAABB_CCDD, 4'b0101);
    param[5] = 32'h12BB_56DD;
    win_read(HB_REG_PARAM + 12'd20, data);
    check(data == 32'h12BB_56DD, "PARAM byte strobes");

    win_write(HB_REG_PROG + 12'd8 * 12'd33 + 12'd4, 32'hCAFE_F00D, 4'b0011);
    win_read(HB_REG_PROG + 12'd8 * 12'd33 + 12'd4, data);
    check(data == 32'h0000_F00D, "PROG partial write of an unwritten element");
    win_read(HB_REG_PROG + 12'd8 * 12'd33, data);
    check(data == 32'h0000_0000, "PROG other half of a new element reads 0");
    win_write(HB_REG_PROG + 12'd8 * 12'd33, 32'h0102_0304);
    win_write(HB_REG_PROG + 12'd8 * 12'd33 + 12'd4, 32'hCAFE_F00D, 4'b1000);
    win_read(HB_REG_PROG + 12'd8 * 12'd33 + 12'd4, data);
    check(data == 32'hCA00_F00D, "PROG byte strobes merge");
    win_read(HB_REG_PROG + 12'd8 * 12'd33, data);
    check(data == 32'h0102_0304, "PROG low word");
    win_write(HB_REG_PROG + 12'd8 * 12'd33, 32'h0);
    win_write(HB_REG_PROG + 12'd8 * 12'd33 + 12'd4, 32'h0);

    win_read(HB_REG_STATUS, data);
    check(data == 32'd0, "outside the windows reads 0 (STATUS)");
    win_read(HB_REG_PARAM + 12'h040, data);
    check(data == 32'd0, "past the parameter table reads 0");
    win_read(HB_REG_PROG - 12'd4, data);
    check(data == 32'd0, "below the program store reads 0");
    win_read(HB_REG_LOG, data);
    check(data == 32'd0, "log window reads 0 here");
  endtask

  // Every built-in, with the element lists of the algorithm table
  task automatic test_builtins();
    string text[9];
    elem_t want[$];
    text[0] = "A(w0);A(r0,w1);A(r1)";
    text[1] = "A(w0);U(r0,w1);D(r1,w0)";
    text[2] = "A(w0);U(r0,w1);D(r1,w0,r0)";
    text[3] = "A(w0);U(r0,w1);D(r1,w0);A(r0)";
    text[4] = "A(w0);U(r0,w1);U(r1,w0);D(r0,w1);D(r1,w0);A(r0)";
    text[5] = "A(w0);U(r0,w1);U(r1,w0);A(r0);D(r0,w1);D(r1,w0);A(r0)";
    text[6] = "A(w0);U(r0,w1,w0,w1);U(r1,w0,w1);D(r1,w0,w1,w0);D(r0,w1,w0)";
    text[7] = "A(w0);U(r0,w1,r1,w0,r0,w1);U(r1,w0,w1);D(r1,w0,w1,w0);D(r0,w1,w0)";
    text[8] = "U(w0);U(r0,w1);U(r1,w0);U(r0,w1);U(r1,w0);U(r0);U(r0,w1,w0);U(r0);U(w1);U(r1,w0,w1);U(r1)";
    for (int alg = 0; alg < 9; alg++) begin
      table_list(text[alg], want);
      run_check($sformatf("ALG %0d all lanes", alg), alg, 0, '1, want);
      run_check($sformatf("ALG %0d random lanes", alg), alg, 0, random_lanes(), want);
    end

    // Wordline disturb on the smallest memory, a mixed subset and every memory
    disturb_list(max_rows(lanes_upto_rows(4)), want);
    run_check("disturb smallest", HB_ALG_DISTURB, 0, lanes_upto_rows(4), want);
    disturb_list(max_rows(lanes_upto_rows(64)), want);
    run_check("disturb rows up to 64", HB_ALG_DISTURB, 0, lanes_upto_rows(64), want);
    param_write(2, 32'd7);
    disturb_list(max_rows(lanes_upto_rows(100)), want);
    run_check("disturb hammer 7", HB_ALG_DISTURB, 0, lanes_upto_rows(100), want);
    param_write(2, 32'h0001_0000);
    disturb_list(max_rows(lanes_upto_rows(16)), want);
    run_check("disturb hammer 65536 counts once", HB_ALG_DISTURB, 0, lanes_upto_rows(16), want);
    param_write(2, 32'd1024);
    disturb_list(max_rows('1), want);
    run_check("disturb all lanes", HB_ALG_DISTURB, 0, '1, want);

    // Procedure II with the reset loop count of 16, a short count and a count of zero
    npsf_list(want);
    check(want.size() == 65, "Procedure II lists 65 elements at the reset count");
    run_check("ALG 9 all lanes", HB_ALG_PROC2, 0, '1, want);
    run_check("ALG 9 random lanes", HB_ALG_PROC2, 0, random_lanes(), want);
    param_write(1, 32'd3);
    npsf_list(want);
    run_check("ALG 9 three steps", HB_ALG_PROC2, 0, random_lanes(), want);
    param_write(1, 32'd0);
    npsf_list(want);
    run_check("ALG 9 count zero", HB_ALG_PROC2, 0, random_lanes(), want);
    param_write(1, 32'd16);

    // Transparent March C-: the reads of elements 2 and 4 expect the complement
    table_list("U(r0);U(c0);U(c1);D(c0);D(c1);U(r0)", want);
    run_check("ALG 11 one lane", HB_ALG_TMARCHCM, 0, random_lane(), want);
    run_check("ALG 11 all lanes", HB_ALG_TMARCHCM, 0, '1, want);

  endtask

  // Two-port March, encoded here from the element table of the specification
  task automatic test_twoport();
    logic [63:0] table_word[6];
    elem_t want[$];
    bit words_ok = 1;
    table_word[0] = element("w0,p0,p1", .bg(1), .pcol(1));
    table_word[1] = element("r0,p1,p0,w1", .bg(1), .prow(1));
    table_word[2] = element("r1,p1,p0,w0", .bg(1), .prow(2), .ppol(1), .spol(1));
    table_word[3] = element("r0,w1", .dir(1), .bg(1));
    table_word[4] = element("r1,w0", .dir(1), .bg(1));
    table_word[5] = element("r0", .bg(1), .last(1));
    foreach (table_word[k]) begin
      rom_index = 6'(k);
      #1;
      if (rom_elem !== table_word[k]) begin
        $display("  ALG 12 element %0d: ROM %h, table %h", k, rom_elem, table_word[k]);
        words_ok = 0;
      end
      if (!elem_legal(table_word[k], k)) words_ok = 0;
    end
    check(words_ok, "ALG 12 ROM words equal the element table and are legal");

    // Broadcast fields, pair fields as {SPOL, PPOL, PCOL, PROW}
    table_list("U(w0,p0,p1);U(r0,p1,p0,w1);U(r1,p1,p0,w0);D(r0,w1);D(r1,w0);A(r0)", want);
    foreach (want[k]) want[k].bg = 1;
    want[0].pair = 5'b00100;
    want[1].pair = 5'b00001;
    want[2].pair = 5'b11010;
    run_check("ALG 12 one lane", HB_ALG_TWOPORT, 0, random_lane(), want);
    run_check("ALG 12 all lanes", HB_ALG_TWOPORT, 0, '1, want);
    run_check("ALG 12 random lanes", HB_ALG_TWOPORT, 0, random_lanes(), want);
  endtask

  // Every pair field value on pairs of both forms among the other kinds
  task automatic test_pairs();
    elem_t want[$];
    int error_elem;
    string kinds[4] = '{"w", "r", "c", "p"};
    logic [63:0] word;
    for (int index = 0; index < 24; index++) begin
      string ops = "";
      int count = 1 + $urandom_range(HB_MAX_OPS - 1);
      int pair_at = $urandom_range(count - 1);
      bit pcol = (index / 3) % 2;
      bit ppol = (index / 6) % 2;
      bit spol = index / 12;
      for (int op = 0; op < count; op++) begin
        string kind = (op == pair_at) ? "p" : kinds[$urandom_range(3)];
        ops = {ops, (op == 0) ? "" : ",", kind, $urandom_range(1) ? "1" : "0"};
      end
      word = element(
          ops,
          .dir($urandom_range(1)),
          .bg(index % 5),
          .prow(index % 3),
          .pcol(pcol),
          .ppol(ppol),
          .spol(spol),
          .last(index == 23)
      );
      prog_write(index, word);
    end
    interpret(0, '1, want, error_elem);
    check(error_elem < 0 && want.size() == 24, "pair program passes the reference");
    run_check("pair fields", HB_ALG_USER, 0, '1, want, error_elem);
    run_check("pair fields, random lanes", HB_ALG_USER, 0, random_lanes(), want, error_elem);
  endtask

  // User programs: nested loops, ISEL and per-memory bounds
  task automatic test_loops();
    elem_t want[$];
    int error_elem;
    int mismatches;
    logic [NM-1:0] act;
    param_write(3, 32'd3);
    param_write(4, 32'd3);
    param_write(6, 32'd2);
    param_write(7, 32'h0005_0000);
    prog_write(10, element("w0"));
    prog_write(11, element("r0,w1", .isel(0)));
    prog_write(12, element("r1", .dir(1), .isel(1), .hammer(3)));
    prog_write(13, element("w0", .isel(1), .loop(1), .lvl(1), .lstart(12), .lcount(4)));
    prog_write(14, element("r0,r0", .isel(0), .loop(1), .lvl(0), .lstart(11), .lcount(6)));
    prog_write(15, element("r0", .isel(1), .last(1)));
    interpret(10, '1, want, error_elem);
    run_check("nested loops", HB_ALG_USER, 10, '1, want, error_elem);

    // Count 0 and 1 run the body once, and a count of 65536 uses its low 16 bits
    prog_write(16, element("w1", .loop(1), .lvl(1), .lstart(16), .lcount(0)));
    prog_write(17, element("r1", .loop(1), .lvl(1), .lstart(17), .lcount(7)));
    prog_write(18, element("r1", .loop(1), .lstart(16), .lcount(6), .last(1)));
    interpret(16, '1, want, error_elem);
    run_check("loop counts 0, 1 and 65536", HB_ALG_USER, 16, '1, want, error_elem);

    // Word-oriented background loop inside a wordline loop
    prog_write(20, element("w0", .amode(1), .isel(0)));
    prog_write(21, element("r0,w1", .bg(4), .isel(1)));
    prog_write(22, element("r1", .bg(4), .isel(1), .loop(1), .lvl(1), .lstart(21), .lcount(15)));
    prog_write(23, element("r0", .amode(2), .isel(0), .loop(1), .lvl(0), .lstart(20), .lcount(14)));
    prog_write(24, element("r0", .last(1)));
    act = lanes_upto_rows(16);
    interpret(20, act, want, error_elem);
    run_check("rows and backgrounds, small lanes", HB_ALG_USER, 20, act, want, error_elem);
    for (int trial = 0; trial < 3; trial++) begin
      act = random_lanes() & lanes_upto_rows(64);
      if (act == '0) act = lanes_upto_rows(4);
      interpret(20, act, want, error_elem);
      run_check($sformatf("rows and backgrounds, random lanes %0d", trial), HB_ALG_USER, 20, act,
                want, error_elem);
    end

    // END on a loop-closing element ends the program when the loop falls through
    prog_write(25, element("w0", .isel(0)));
    prog_write(26, element("r0", .isel(0), .loop(1), .lstart(25), .lcount(3), .last(1)));
    interpret(25, '1, want, error_elem);
    run_check("END closing a loop", HB_ALG_USER, 25, '1, want, error_elem);

    // A bounded loop skips a memory past its own bound whichever counter ISEL names
    prog_write(27, element("w0"));
    prog_write(28, element("c0", .amode(1), .isel(1), .loop(1), .lstart(28), .lcount(14), .last(1)
               ));
    prog_write(29, element("w0", .bg(4), .isel(1)));
    prog_write(30, element("r0", .bg(4), .isel(1), .loop(1), .lstart(29), .lcount(15), .last(1)));
    prog_write(31, element("w0", .amode(1), .isel(0)));
    prog_write(32, element("r0", .isel(1), .loop(1), .lvl(1), .lstart(32), .lcount(3)));
    prog_write(33, element("r0", .amode(1), .isel(1)));
    prog_write(34, element("r1", .isel(1), .loop(1), .lstart(31), .lcount(14), .last(1)));
    prog_write(35, element("w0", .isel(0)));
    prog_write(36, element("r0", .bg(4), .isel(0), .loop(1), .lvl(1), .lstart(36), .lcount(15)));
    prog_write(37, element("r0", .isel(1), .loop(1), .lstart(35), .lcount(4), .last(1)));
    act = lanes_upto_words(1024);
    interpret(27, act, want, error_elem);
    run_check("rows loop, ISEL on the inner counter", HB_ALG_USER, 27, act, want, error_elem);
    interpret(29, act, want, error_elem);
    run_check("background loop, ISEL on the inner counter", HB_ALG_USER, 29, act, want, error_elem);
    for (int trial = 0; trial < 2; trial++) begin
      act = (trial == 0) ? lanes_upto_words(1024) : random_lanes();
      interpret(31, act, want, error_elem);
      run_check($sformatf("rows loop around a counted loop %0d", trial), HB_ALG_USER, 31, act, want,
                error_elem);
      interpret(35, act, want, error_elem);
      run_check($sformatf("background loop inside a counted loop %0d", trial), HB_ALG_USER, 35, act,
                want, error_elem);
    end
    interpret(27, '1, want, error_elem);
    mismatches = 0;
    foreach (want[k])
      if (want[k].iter != 0 || want[k].skip[0] != (want[k].elem == 28 && k > 64)) mismatches++;
    check(want.size() == 1 + HB_MAX_ROWS && mismatches == 0,
          "reference: rows loop iterations, ISEL value 0 and lane 0 past its bound");
  endtask

  // Retention pauses, including one on the first element
  task automatic test_pauses();
    elem_t want[$];
    int error_elem;
    param_write(8, 32'd5);
    param_write(9, 32'd40);
    param_write(10, 32'd1);
    param_write(11, 32'd0);
    prog_write(0, element("w0", .pause(8)));
    prog_write(1, element("r0,w1"));
    prog_write(2, element("r1", .pause(9)));
    prog_write(3, element("r1,w0", .dir(1), .pause(10)));
    prog_write(4, element("r0", .pause(11), .last(1)));
    interpret(0, '1, want, error_elem);
    run_check("pauses", HB_ALG_USER, 0, '1, want, error_elem);
  endtask

  // Illegal elements end the run before they are broadcast
  task automatic test_errors();
    elem_t want[$];
    int error_elem;
    logic [63:0] bad[$];
    string what[$];
    logic [63:0] word;
    word = element("r0,w1");
    bad.push_back(word ^ 64'h20);
    what.push_back("parity");
    bad.push_back(element("r0,p1", .bg(5)));
    what.push_back("pair on BG 5");
    bad.push_back(element("w1,p0,r0", .bg(6), .prow(1)));
    what.push_back("pair on BG 6");
    word = element("r0,w1,r1", .bg(5));
    word[8:7] = 2'd3;
    bad.push_back(with_parity(word));
    what.push_back("pair as the last listed operation on BG 5");
    bad.push_back(element("r0,p0", .prow(3)));
    what.push_back("PROW 3 with a pair");
    bad.push_back(element("r0,w1", .prow(3), .pcol(1)));
    what.push_back("PROW 3 without a pair");
    word = element("r0,w1", .amode(3));
    bad.push_back(word);
    what.push_back("reserved AMODE");
    bad.push_back(element("r0", .bg(7)));
    what.push_back("reserved BG 7");
    bad.push_back(element("r0", .bg(15)));
    what.push_back("reserved BG 15");
    word = element("r0");
    word[62] = 1'b1;
    bad.push_back(with_parity(word));
    what.push_back("reserved bit 62");
    bad.push_back(element("r0", .loop(1), .lstart(45)));
    what.push_back("LSTART above its own index");
    foreach (bad[k]) begin
      int position = 1 + (k % 3);
      prog_write(40, element("w0"));
      prog_write(41, element("r0,w1"));
      prog_write(42, element("r1,w0"));
      prog_write(43, element("r0", .last(1)));
      prog_write(40 + position, bad[k]);
      interpret(40, '1, want, error_elem);
      check(error_elem == 40 + position, {what[k], ": reference flags the element"});
      run_check({"error ", what[k]}, HB_ALG_USER, 40, '1, want, error_elem);
    end

    // Legal look-alikes
    word = element("r0,w1", .bg(5));
    word[8:7] = 2'd3;
    prog_write(41, with_parity(word));
    prog_write(42, element("r1", .lstart(50)));
    interpret(40, '1, want, error_elem);
    check(error_elem < 0, "legal look-alikes pass the reference");
    run_check("pair past NOPS on BG 5 and LSTART without LOOP", HB_ALG_USER, 40, '1, want,
              error_elem);
    word = element("r0,w1", .bg(6));
    word[23:21] = 3'b110;
    prog_write(41, with_parity(word));
    prog_write(42, element("p1,r0,p0", .bg(4), .prow(2), .pcol(1), .ppol(1), .spol(1)));
    prog_write(43, element("r0", .bg(6), .prow(2), .pcol(1), .ppol(1), .spol(1), .last(1)));
    interpret(40, '1, want, error_elem);
    check(error_elem < 0, "pair look-alikes pass the reference");
    run_check("pairs off BG 5 and 6, pair fields on BG 6", HB_ALG_USER, 40, '1, want, error_elem);

    // The first element bad, and the store running past its last element
    prog_write(45, element("w0") ^ 64'h1);
    interpret(45, '1, want, error_elem);
    run_check("error on the first element", HB_ALG_USER, 45, '1, want, error_elem);
    for (int index = 56; index < HB_PROG_DEPTH; index++) prog_write(index, element("r0"));
    interpret(56, '1, want, error_elem);
    run_check("element 63 without END", HB_ALG_USER, 56, '1, want, error_elem);
  endtask

  // Never-written elements read as zero, which is a legal single write
  task automatic test_unwritten();
    elem_t want[$];
    int error_elem;
    interpret(46, '1, want, error_elem);
    run_check("unwritten elements", HB_ALG_USER, 46, '1, want, error_elem);
  endtask

  // Aborts early, inside elements, inside a pause and during the final drain
  task automatic test_aborts();
    elem_t want[$];
    int error_elem;
    string text = "A(w0);U(r0,w1);U(r1,w0);D(r0,w1);D(r1,w0);A(r0)";
    table_list(text, want);
    run_check("abort at start", HB_ALG_MARCHCM, 0, '1, want, -1, 0);
    run_check("abort in the first fetch", HB_ALG_MARCHCM, 0, '1, want, -1, 1);
    lane_len_max = 16;
    for (int trial = 0; trial < 12; trial++) begin
      int when = $urandom_range(70);
      run_check($sformatf("abort after %0d cycles", when), HB_ALG_MARCHCM, 0, random_lanes(), want,
                -1, when);
    end
    check(aborts_landed >= 8, $sformatf("%0d aborts landed inside a run", aborts_landed));
    lane_len_max = LANE_LEN_MAX;
    interpret(0, '1, want, error_elem);
    run_check("abort in a pause", HB_ALG_USER, 0, '1, want, -1, 40);
    lane_len_max = 40;
    table_list(text, want);
    run_check("abort in long elements", HB_ALG_MARCHCM, 0, '1, want, -1, 60);
    lane_len_max = LANE_LEN_MAX;
  endtask

  // Log and analysis enables of every element broadcast in the last run
  function automatic bit run_enables(bit log_en, bit bira_en);
    if (seen.size() == 0) return 0;
    foreach (seen[k]) if (seen[k].log_en != log_en || seen[k].bira_en != bira_en) return 0;
    return 1;
  endfunction

  // Run flags travel with the broadcast, and the transparent flag follows the client while
  // the sequencer is idle. The scheduler never offers the log or the analysis to an in-field
  // run, so the transparent run has both off.
  task automatic test_flags();
    elem_t want[$];
    table_list("A(w0);U(r0,w1);D(r1,w0)", want);
    sched_seq_transparent = 1'b1;
    sched_log_en = 1'b0;
    sched_bira_en = 1'b0;
    run_check("run flags", HB_ALG_MATSP, 0, '1, want);
    check(run_enables(0, 0), "run flags broadcast");
    check(seq_bc_transparent, "transparent flag held after the run");
    sched_seq_transparent = 1'b0;
    sched_bira_en = 1'b1;
    run_check("run flags again", HB_ALG_MATSP, 0, '1, want);
    check(run_enables(0, 1), "run flags follow the run");
    check(!seq_bc_transparent, "transparent flag follows the client");
    sched_log_en  = 1'b1;
    sched_bira_en = 1'b0;
    run_check("log flag", HB_ALG_MATSP, 0, '1, want);
    check(run_enables(1, 0), "log flag broadcast");
    sched_log_en = 1'b0;
  endtask

  // The in-field self-check and restore drive the lanes with the sequencer idle, so the log
  // and analysis enables of a run with both must be low from its end on, even while the
  // scheduler still offers them.
  task automatic test_idle_enables();
    elem_t want[$];
    int high_cycles = 0;
    table_list("A(w0);U(r0,w1);D(r1,w0)", want);
    sched_log_en  = 1'b1;
    sched_bira_en = 1'b1;
    run_check("log and analysis run", HB_ALG_MATSP, 0, '1, want);
    check(run_enables(1, 1), "log and analysis enables broadcast in the run");
    sched_seq_transparent = 1'b1;
    repeat (64) begin
      if (seq_bc_log_en || seq_bc_bira_en) high_cycles++;
      @(negedge clk);
    end
    check(high_cycles == 0, $sformatf(
          "log or analysis enable in %0d of 64 idle cycles after a run with both", high_cycles));
    sched_seq_transparent = 1'b0;
    run_check("log and analysis run again", HB_ALG_MATSP, 0, '1, want);
    check(run_enables(1, 1), "log and analysis enables broadcast in the next run");
    sched_log_en  = 1'b0;
    sched_bira_en = 1'b0;
  endtask

  initial begin
    abort_cycle = -1;
    param[0] = 32'd0;
    param[1] = 32'd16;
    param[2] = 32'd1024;
    for (int entry = 3; entry < HB_PARAM_DEPTH; entry++) param[entry] = 32'd0;
    for (int index = 0; index < HB_PROG_DEPTH; index++) prog[index] = 64'd0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    test_window();
    test_unwritten();
    test_builtins();
    test_loops();
    test_pauses();
    test_errors();
    test_aborts();
    test_flags();
    test_idle_enables();
    test_twoport();
    test_pairs();
    check(!bc_while_idle, "no broadcast outside a run");
    check(enables_while_idle == 0, $sformatf(
          "log or analysis enable broadcast in %0d idle cycles", enables_while_idle));
    check(!win_idle_nonzero, "window read data zero without a read");

    $display("tb_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_seq failed");
    $finish;
  end

endmodule

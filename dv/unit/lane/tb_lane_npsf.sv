// Procedure II through the lanes of four 256-word by 16-bit memories (DR-3)

package tb_lane_npsf_pkg;
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("tb_lane_npsf: FAIL %s", what);
    end
  endfunction

  // Role code (pc - 3r - set) mod 8: odd is a base cell, even x is subgroup x / 2 (T, B, L, R),
  // which takes bit 3 - x / 2 of the Gray code of the step
  function automatic bit npsf_value(int set, int r, int pc, int iter, bit base_value);
    int code;
    int step;
    int gray;
    code = (pc - 3 * r - set) % 8;
    if (code < 0) code += 8;
    if (code % 2 == 1) return base_value;
    step = iter % 16;
    gray = step ^ (step >> 1);
    return 1'((gray >> (3 - code / 2)) & 1);
  endfunction
endpackage

// Cell array behind one lane. Every read records, for each bit, the stored value of its cell
// and of the four neighbors (bit 0 north, 1 east, 2 south, 3 west) as one of 32 combinations.
// An optional static NPSF forces its victim while the neighbors inside the array hold the
// pattern, checked after every write.
module tb_npsf_sram #(
    parameter int LANE = 0,
    parameter int ROWS = 128,
    parameter int CMUX = 2,
    parameter int AW = 8,
    parameter int DW = 16,
    parameter int RLAT = 1,
    parameter int CE_POL = 1,
    parameter int WE_POL = 1,
    parameter int MASK_POL = 1,
    parameter int LAYOUT = 0,
    parameter int TWIST = 0,
    parameter logic [63:0] APERM = 0,
    parameter logic [15:0] AINV = 0
) (
    input logic clk,
    input logic mem_ce,
    input logic mem_we,
    input logic [AW-1:0] mem_addr,
    input logic [DW-1:0] mem_wdata,
    input logic [DW-1:0] mem_bmask,
    output logic [DW-1:0] mem_rdata
);
  import tb_lane_npsf_pkg::*;

  localparam int COLS = DW * CMUX;

  bit cells[ROWS][COLS];
  bit [31:0] seen[ROWS][COLS];
  int reads = 0;
  int writes = 0;
  int range_errors = 0;
  logic [DW-1:0] pending;
  bit pending_valid = 0;

  bit fault_on = 0;
  int fault_row;
  int fault_col;
  int fault_pattern;
  bit fault_value;

  function automatic int phys_col(int b, int c);
    if (LAYOUT == 1 && (b % 2) == 1) return b * CMUX + (CMUX - 1 - c);
    return b * CMUX + c;
  endfunction

  function automatic bit twist(int r, int pc);
    if (TWIST == 1) return pc % 2 == 1;
    if (TWIST == 2) return (pc % 2 == 1) && ((r >> 1) % 2 == 1);
    return 0;
  endfunction

  function automatic int phys_address(int pin);
    int phys;
    phys = 0;
    for (int k = 0; k < AW; k++) phys |= (((pin >> k) & 1) ^ AINV[k]) << APERM[4*k+:4];
    return phys;
  endfunction

  function automatic int neighbors(int r, int pc);
    int pattern;
    pattern = 0;
    if (r > 0) pattern |= int'(cells[r-1][pc]);
    if (pc + 1 < COLS) pattern |= int'(cells[r][pc+1]) << 1;
    if (r + 1 < ROWS) pattern |= int'(cells[r+1][pc]) << 2;
    if (pc > 0) pattern |= int'(cells[r][pc-1]) << 3;
    return pattern;
  endfunction

  // Missing neighbors at the array edge match any pattern bit
  function automatic bit fault_sensitized();
    int mask;
    mask = 0;
    if (fault_row > 0) mask |= 1;
    if (fault_col + 1 < COLS) mask |= 2;
    if (fault_row + 1 < ROWS) mask |= 4;
    if (fault_col > 0) mask |= 8;
    return (neighbors(fault_row, fault_col) & mask) == (fault_pattern & mask);
  endfunction

  always @(posedge clk) begin
    if (pending_valid) mem_rdata <= pending;
    pending_valid <= 0;
    if (mem_ce == CE_POL[0]) begin
      int phys;
      int r;
      int c;
      logic [DW-1:0] word;
      phys = phys_address(int'(mem_addr));
      r = phys / CMUX;
      c = phys % CMUX;
      if (r >= ROWS) begin
        range_errors++;
      end else if (mem_we == WE_POL[0]) begin
        writes++;
        for (int b = 0; b < DW; b++)
        if (mem_bmask[b] == MASK_POL[0])
          cells[r][phys_col(b, c)] = mem_wdata[b] ^ twist(r, phys_col(b, c));
        if (fault_on && fault_sensitized()) cells[fault_row][fault_col] = fault_value;
      end else begin
        reads++;
        for (int b = 0; b < DW; b++) begin
          int pc;
          pc = phys_col(b, c);
          seen[r][pc] |= 32'd1 << (int'(cells[r][pc]) * 16 + neighbors(r, pc));
          word[b] = cells[r][pc] ^ twist(r, pc);
        end
        if (RLAT == 1) mem_rdata <= word;
        else begin
          pending <= word;
          pending_valid <= 1;
        end
      end
    end
  end

  task automatic clear_record();
    for (int r = 0; r < ROWS; r++) for (int pc = 0; pc < COLS; pc++) seen[r][pc] = 0;
    reads  = 0;
    writes = 0;
  endtask

  // Every cell holds its pattern value with the base cells at 0
  task automatic check_pattern(int set, int iter);
    int bad;
    bad = 0;
    for (int r = 0; r < ROWS; r++)
      for (int pc = 0; pc < COLS; pc++) if (cells[r][pc] != npsf_value(set, r, pc, iter, 0)) bad++;
    check(bad == 0, $sformatf(
          "lane %0d set %0d step %0d: %0d cells off the pattern", LANE, set, iter, bad));
  endtask

  task automatic check_coverage(int depth);
    int inner;
    int complete;
    inner = 0;
    complete = 0;
    for (int r = 1; r + 1 < ROWS; r++)
      for (int pc = 1; pc + 1 < COLS; pc++) begin
        inner++;
        if (seen[r][pc] == 32'hFFFF_FFFF) complete++;
      end
    $display(
        "tb_lane_npsf: lane %0d (%0d rows, %0d columns, column mux %0d): %0d of %0d cells with four neighbors saw all 32 combinations in %0d reads",
        LANE, ROWS, COLS, CMUX, complete, inner, reads);
    check(inner > 0 && complete == inner, $sformatf(
          "lane %0d: %0d of %0d cells with four neighbors saw all 32 combinations",
          LANE,
          complete,
          inner
          ));
    check(reads == 64 * depth && writes == 97 * depth && range_errors == 0, $sformatf(
          "lane %0d: %0d reads, %0d writes, %0d out of range, 64N and 97N expected",
          LANE,
          reads,
          writes,
          range_errors
          ));
  endtask
endmodule

module tb_lane_npsf;
  import tb_lane_npsf_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int WATCHDOG = 400_000;
  localparam int NM = HB_NMEM;

  logic clk = 0;
  logic rst_n = 0;
  logic seq_bc_start = 0;
  logic seq_bc_tag = 0;
  logic seq_bc_run = 0;
  logic [HB_EL_OPS_W-1:0] seq_bc_ops = 0;
  logic [HB_EL_NOPS_W-1:0] seq_bc_nops = 0;
  logic seq_bc_dir = 0;
  logic seq_bc_order = 0;
  logic [HB_EL_AMODE_W-1:0] seq_bc_amode = 0;
  logic [HB_EL_BG_W-1:0] seq_bc_bg = 0;
  logic [15:0] seq_bc_hammer = 1;
  logic [15:0] seq_bc_iter = 0;
  logic [HB_PROG_AW-1:0] seq_bc_elem = 0;
  logic [NM-1:0] sched_lane_act = 0;
  logic sched_por_tm = 0;
  logic sched_clr_p = 0;
  logic [NM-1:0] own_req = 0;
  logic [NM-1:0] own_gnt = 0;
  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  logic [NM-1:0] lane_window;
  logic [NM-1:0] lane_port_err_p;
  logic [NM-1:0] lane_fail;
  logic [NM*HB_MS_COUNT_W-1:0] lane_fail_count;
  int cycle = 0;
  int port_error_cycles = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_lane_npsf: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_lane_npsf: watchdog");
    end
    if (rst_n && lane_port_err_p != 0) port_error_cycles++;
  end

  for (genvar lane = 0; lane < NM; lane++) begin : g_lane
    localparam int AW = HB_MEM_AW[16*lane+:16];
    localparam int DW = HB_MEM_WIDTH[16*lane+:16];

    logic mem_ce;
    logic mem_we;
    logic [AW-1:0] mem_addr;
    logic [DW-1:0] mem_wdata;
    logic [DW-1:0] mem_bmask;
    logic [DW-1:0] mem_rdata;
    logic [DW-1:0] fn_rdata;

    hb_lane #(
        .LANE(lane)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .seq_bc_start(seq_bc_start),
        .seq_bc_tag(seq_bc_tag),
        .seq_bc_run(seq_bc_run),
        .seq_bc_abort(1'b0),
        .seq_bc_ops(seq_bc_ops),
        .seq_bc_nops(seq_bc_nops),
        .seq_bc_dir(seq_bc_dir),
        .seq_bc_order(seq_bc_order),
        .seq_bc_amode(seq_bc_amode),
        .seq_bc_bg(seq_bc_bg),
        .seq_bc_hammer(seq_bc_hammer),
        .seq_bc_iter(seq_bc_iter),
        .seq_bc_skip(1'b0),
        .seq_bc_elem(seq_bc_elem),
        .seq_bc_transparent(1'b0),
        .seq_bc_log_en(1'b0),
        .seq_bc_bira_en(1'b0),
        .sched_lane_act(sched_lane_act[lane]),
        .sched_por_tm(sched_por_tm),
        .own_req(own_req[lane]),
        .own_gnt(own_gnt[lane]),
        .sched_clr_p(sched_clr_p),
        .log_credit_free('0),
        .log_credit_ret_p(1'b0),
        .fn_ce(!HB_MEM_CE_POL[16*lane]),
        .fn_we(!HB_MEM_WE_POL[16*lane]),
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
        .lane_tag(lane_tag[lane]),
        .lane_idle(lane_idle[lane]),
        .lane_window(lane_window[lane]),
        .lane_port_err_p(lane_port_err_p[lane]),
        .lane_fail(lane_fail[lane]),
        .lane_fail_count(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]),
        .sched_spare_pass(2'd0),
        .sched_spare_clr_p(1'b0)
    );

    tb_npsf_sram #(
        .LANE(lane),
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
        .mem_wdata(mem_wdata),
        .mem_bmask(mem_bmask),
        .mem_rdata(mem_rdata)
    );
  end

  function automatic logic [2:0] op(logic [1:0] kind, logic inv);
    return {kind, inv};
  endfunction

  // One element broadcast as the sequencer sends it, then the barrier
  task automatic element(logic [23:0] ops, int nops, int bg, int iter, int index);
    @(negedge clk);
    seq_bc_tag = !seq_bc_tag;
    seq_bc_ops = ops;
    seq_bc_nops = nops[2:0];
    seq_bc_dir = 0;
    seq_bc_order = 0;
    seq_bc_amode = HB_AMODE_ALL;
    seq_bc_bg = bg[3:0];
    seq_bc_hammer = 1;
    seq_bc_iter = iter[15:0];
    seq_bc_elem = index[HB_PROG_AW-1:0];
    seq_bc_start = 1;
    @(negedge clk);
    seq_bc_start = 0;
    seq_bc_ops = 24'($urandom());
    seq_bc_bg = 4'($urandom());
    seq_bc_iter = 16'($urandom());
    while (!((lane_tag == {NM{seq_bc_tag}}) && (&lane_idle))) @(negedge clk);
  endtask

  task automatic check_patterns(int set, int iter);
    g_lane[0].u_sram.check_pattern(set, iter);
    g_lane[1].u_sram.check_pattern(set, iter);
    g_lane[2].u_sram.check_pattern(set, iter);
    g_lane[3].u_sram.check_pattern(set, iter);
  endtask

  // Procedure II: clear, then 16 steps of the pattern write and the base cell element per set
  task automatic procedure_two(bit check_steps);
    logic [23:0] w0;
    logic [23:0] base;
    w0   = {21'd0, op(HB_OPK_W, 0)};
    base = {12'd0, op(HB_OPK_W, 0), op(HB_OPK_R, 1), op(HB_OPK_W, 1), op(HB_OPK_R, 0)};
    element(w0, 0, HB_BG_SOLID, 0, 0);
    for (int set = 0; set < 2; set++) begin
      for (int iter = 0; iter < 16; iter++) begin
        element(w0, 0, HB_BG_NPSF_A + set, iter, 1 + 2 * set);
        if (check_steps) check_patterns(set, iter);
        element(base, 3, HB_BG_NPSF_A + set, iter, 2 + 2 * set);
        if (check_steps) check_patterns(set, iter);
      end
    end
    repeat (12) @(negedge clk);
  endtask

  task automatic clear_results();
    @(negedge clk);
    sched_clr_p = 1;
    @(negedge clk);
    sched_clr_p = 0;
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1;
    sched_por_tm = 1;
    sched_lane_act = {NM{1'b1}};
    seq_bc_run = 1;
    repeat (2) @(negedge clk);

    // Fault-free: the patterns land, no lane fails, every inner cell sees all 32
    procedure_two(1);
    for (int lane = 0; lane < NM; lane++)
    check(!lane_fail[lane] && lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W] == 0, $sformatf(
          "lane %0d fails a fault-free memory", lane));
    g_lane[0].u_sram.check_coverage(HB_MEM_DEPTH[0+:16]);
    g_lane[1].u_sram.check_coverage(HB_MEM_DEPTH[16+:16]);
    g_lane[2].u_sram.check_coverage(HB_MEM_DEPTH[32+:16]);
    g_lane[3].u_sram.check_coverage(HB_MEM_DEPTH[48+:16]);

    // One static NPSF per memory, a different cell and pattern each, all found. The patterns
    // put the east and west neighbors at different values, which word writes on the word
    // grid never apply with column mux 1 or 2.
    clear_results();
    g_lane[0].u_sram.clear_record();
    g_lane[1].u_sram.clear_record();
    g_lane[2].u_sram.clear_record();
    g_lane[3].u_sram.clear_record();
    g_lane[0].u_sram.fault_on = 1;
    g_lane[0].u_sram.fault_row = 40;
    g_lane[0].u_sram.fault_col = 9;
    g_lane[0].u_sram.fault_pattern = 4'b1000;
    g_lane[0].u_sram.fault_value = 1;
    g_lane[1].u_sram.fault_on = 1;
    g_lane[1].u_sram.fault_row = 131;
    g_lane[1].u_sram.fault_col = 6;
    g_lane[1].u_sram.fault_pattern = 4'b0010;
    g_lane[1].u_sram.fault_value = 0;
    g_lane[2].u_sram.fault_on = 1;
    g_lane[2].u_sram.fault_row = 77;
    g_lane[2].u_sram.fault_col = 20;
    g_lane[2].u_sram.fault_pattern = 4'b1101;
    g_lane[2].u_sram.fault_value = 1;
    g_lane[3].u_sram.fault_on = 1;
    g_lane[3].u_sram.fault_row = 200;
    g_lane[3].u_sram.fault_col = 11;
    g_lane[3].u_sram.fault_pattern = 4'b0111;
    g_lane[3].u_sram.fault_value = 0;
    procedure_two(0);
    for (int lane = 0; lane < NM; lane++)
    check(lane_fail[lane] && lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W] != 0, $sformatf(
          "lane %0d misses its static NPSF", lane));

    check(port_error_cycles == 0, $sformatf("%0d cycles with a port error", port_error_cycles));
    $display("tb_lane_npsf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lane_npsf failed");
    $finish;
  end
endmodule

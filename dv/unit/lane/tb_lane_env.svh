// Check counters, memory model and sequencer stand-in shared by the lane testbenches

package tb_lane_env_pkg;
  string bench = "lane testbench";
  int passed = 0;
  int failed = 0;
  int reported = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $display("%s: FAIL %0t: %s", bench, $time, what);
      end
    end
  endfunction

  function automatic logic [2:0] op(logic [1:0] kind, logic inv);
    return {kind, inv};
  endfunction

  // Neighborhood pattern of set A (0) or B (1): code (pc - 3r - set) mod 8, odd codes are base
  // cells and take the base value, even codes name subgroups T, B, L, R, which take bits 3 to 0
  // of the Gray code of step i mod 16
  function automatic bit npsf_value(int set, int r, int pc, int i, bit base_value);
    int code;
    int step;
    int gray;
    code = (pc - 3 * r - set) % 8;
    if (code < 0) code += 8;
    if (code % 2 == 1) return base_value;
    step = i % 16;
    gray = step ^ (step >> 1);
    return 1'((gray >> (3 - code / 2)) & 1);
  endfunction
endpackage

// SRAM that keeps physical cell values behind the pins of one lane
//
// An access outside the array is a failed check with STRICT set, and is only counted in
// range_errors without it. With RECORD set, every read also notes which of the 32 values of
// the cell and its four neighbors (bit 0 north, 1 east, 2 south, 3 west) each bit saw. A
// stuck-at cell is applied at reads, and a static NPSF forces its victim after every write
// while the neighbors inside the array hold its pattern. With fault_blocked set, the NPSF
// instead keeps a victim that held fault_value at that value through such a write, so the
// victim cannot fall from 1 (fault_value 1) or rise from 0 (fault_value 0) under the
// pattern. A two-port register file reads at
// mem_addr with mem_ce and writes at mem_waddr with mem_we, the read seeing the array from
// before the write, and both ports on one word in one cycle is a failed check.
module tb_lane_sram #(
    parameter int LANE = 0,
    parameter bit TWO_PORT = 0,
    parameter int ROWS = 64,
    parameter int CMUX = 1,
    parameter int AW = 6,
    parameter int DW = 8,
    parameter int RLAT = 1,
    parameter int CE_POL = 1,
    parameter int WE_POL = 1,
    parameter int MASK_POL = 1,
    parameter int LAYOUT = 0,
    parameter int TWIST = 0,
    parameter logic [63:0] APERM = 64'hFEDC_BA98_7654_3210,
    parameter logic [15:0] AINV = 0,
    parameter bit STRICT = 1,
    parameter bit RECORD = 0
) (
    input logic clk,
    input logic mem_ce,
    input logic mem_we,
    input logic [AW-1:0] mem_addr,
    input logic [AW-1:0] mem_waddr,
    input logic [DW-1:0] mem_wdata,
    input logic [DW-1:0] mem_bmask,
    output logic [DW-1:0] mem_rdata
);
  import tb_lane_env_pkg::*;

  localparam int COLS = DW * CMUX;
  localparam int DEPTH = ROWS * CMUX;

  bit cells[ROWS][COLS];
  logic [DW-1:0] pending;
  bit pending_valid = 0;
  int reads = 0;
  int writes = 0;
  int range_errors = 0;
  int both_ports = 0;

  bit stuck_on = 0;
  int stuck_row;
  int stuck_col;
  bit stuck_value;

  bit fault_on = 0;
  int fault_row;
  int fault_col;
  int fault_pattern;
  bit fault_value;
  bit fault_blocked = 0;

  function automatic void set_fault(bit blocked, bit value, int row, int col, int pattern);
    fault_on = 1;
    fault_blocked = blocked;
    fault_value = value;
    fault_row = row;
    fault_col = col;
    fault_pattern = pattern;
  endfunction

  bit [31:0] seen[RECORD ? ROWS : 1][RECORD ? COLS : 1];

  function automatic int phys_col(int b, int c);
    if (LAYOUT == 1 && (b % 2) == 1) return b * CMUX + (CMUX - 1 - c);
    return b * CMUX + c;
  endfunction

  function automatic bit twist(int r, int pc);
    if (TWIST == 1) return pc % 2 == 1;
    if (TWIST == 2) return (pc % 2 == 1) && ((r >> 1) % 2 == 1);
    return 0;
  endfunction

  // Inverse scramble: physical bit perm[k] is pin bit k xor inv[k]
  function automatic int phys_address(int pin);
    int phys;
    phys = 0;
    for (int k = 0; k < AW; k++) phys |= (((pin >> k) & 1) ^ AINV[k]) << APERM[4*k+:4];
    return phys;
  endfunction

  // Pin address of the word that holds the stuck cell
  function automatic int stuck_pin();
    for (int pin = 0; pin < (1 << AW); pin++) begin
      int phys;
      phys = phys_address(pin);
      if (phys / CMUX == stuck_row)
        for (int b = 0; b < DW; b++) if (phys_col(b, phys % CMUX) == stuck_col) return pin;
    end
    return -1;
  endfunction

  // Column position of the word that holds the stuck cell
  function automatic int stuck_position();
    return phys_address(stuck_pin()) % CMUX;
  endfunction

  // Pin address of physical row r at column position c
  function automatic int pin_at(int r, int c);
    for (int pin = 0; pin < (1 << AW); pin++) if (phys_address(pin) == r * CMUX + c) return pin;
    return -1;
  endfunction

  function automatic bit read_cell(int r, int pc);
    if (stuck_on && r == stuck_row && pc == stuck_col) return stuck_value;
    return cells[r][pc];
  endfunction

  function automatic int neighbors(int r, int pc);
    int around;
    around = 0;
    if (r > 0) around |= int'(cells[r-1][pc]);
    if (pc + 1 < COLS) around |= int'(cells[r][pc+1]) << 1;
    if (r + 1 < ROWS) around |= int'(cells[r+1][pc]) << 2;
    if (pc > 0) around |= int'(cells[r][pc-1]) << 3;
    return around;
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
    bit read;
    bit write;
    int read_phys;
    int write_phys;
    read = mem_ce == CE_POL[0] && (TWO_PORT || mem_we != WE_POL[0]);
    write = (TWO_PORT || mem_ce == CE_POL[0]) && mem_we == WE_POL[0];
    read_phys = phys_address(int'(mem_addr));
    write_phys = phys_address(int'(TWO_PORT ? mem_waddr : mem_addr));
    if (pending_valid) mem_rdata <= pending;
    pending_valid <= 0;
    if (read && write) begin
      both_ports++;
      check(read_phys != write_phys, $sformatf(
            "lane %0d both ports on pin address %0h", LANE, mem_addr));
    end

    // The read takes the array from before the cycle's write
    if (read) begin
      int r;
      int c;
      logic [DW-1:0] word;
      r = read_phys / CMUX;
      c = read_phys % CMUX;
      if (STRICT)
        check(r < ROWS, $sformatf("lane %0d pin address %0h out of range", LANE, mem_addr));
      if (r >= ROWS) begin
        range_errors++;
      end else begin
        reads++;
        for (int b = 0; b < DW; b++) begin
          int pc;
          pc = phys_col(b, c);
          if (RECORD) seen[r][pc] |= 32'd1 << (int'(cells[r][pc]) * 16 + neighbors(r, pc));
          word[b] = read_cell(r, pc) ^ twist(r, pc);
        end
        if (RLAT == 1) mem_rdata <= word;
        else begin
          pending <= word;
          pending_valid <= 1;
        end
      end
    end
    if (write) begin
      int r;
      int c;
      r = write_phys / CMUX;
      c = write_phys % CMUX;
      if (STRICT)
        check(r < ROWS, $sformatf(
              "lane %0d pin address %0h out of range", LANE, TWO_PORT ? mem_waddr : mem_addr));
      if (r >= ROWS) begin
        range_errors++;
      end else begin
        bit held;
        held = cells[fault_row][fault_col];
        writes++;
        for (int b = 0; b < DW; b++) begin
          if (mem_bmask[b] == MASK_POL[0]) begin
            cells[r][phys_col(b, c)] = mem_wdata[b] ^ twist(r, phys_col(b, c));
          end
        end
        if (fault_on && fault_sensitized() && (!fault_blocked || held == fault_value))
          cells[fault_row][fault_col] = fault_value;
      end
    end
  end

  // Word view at the pin address
  // A task of the testbench's generate block cannot reach this instance by name when
  // built with Verilator, so the memory keeps its own copy of the contents before a test.
  logic [DW-1:0] original[DEPTH];

  function automatic logic [DW-1:0] load_word(int pin);
    int phys;
    int r;
    int c;
    logic [DW-1:0] word;
    phys = phys_address(pin);
    r = phys / CMUX;
    c = phys % CMUX;
    for (int b = 0; b < DW; b++) word[b] = cells[r][phys_col(b, c)] ^ twist(r, phys_col(b, c));
    return word;
  endfunction

  function automatic void store_word(int pin, logic [DW-1:0] word);
    int phys;
    int r;
    int c;
    phys = phys_address(pin);
    r = phys / CMUX;
    c = phys % CMUX;
    for (int b = 0; b < DW; b++) cells[r][phys_col(b, c)] = word[b] ^ twist(r, phys_col(b, c));
  endfunction

  task automatic fill();
    for (int a = 0; a < DEPTH; a++) begin
      original[a] = DW'({$urandom, $urandom, $urandom});
      store_word(a, original[a]);
    end
  endtask

  // Words now complemented, and words neither original nor complemented
  function automatic void census(output int complemented, output int broken);
    complemented = 0;
    broken = 0;
    for (int a = 0; a < DEPTH; a++) begin
      if (load_word(a) == ~original[a]) complemented++;
      else if (load_word(a) != original[a]) broken++;
    end
  endfunction

  function automatic logic [DW-1:0] word_at(int address);
    return original[address];
  endfunction

  // Physical pattern of a background, from the background table
  function automatic bit pattern(int bg, int r, int pc, int b, int i);
    case (bg)
      1: return (r + pc) % 2 == 1;
      2: return r % 2 == 1;
      3: return pc % 2 == 1;
      4: return (i == 0) ? 0 : ((b >> (i - 1)) & 1);
      default: return 0;
    endcase
  endfunction

  // Cell expected from a background write with polarity inv, or its whole complement
  function automatic bit expected_cell(int bg, int r, int pc, int b, int i, bit inv, bit flipped);
    bit value;
    if (bg == 5 || bg == 6) value = npsf_value(bg - 5, r, pc, i, inv);
    else value = pattern(bg, r, pc, b, i) ^ inv;
    return value ^ flipped;
  endfunction

  task automatic check_array(int bg, int iter, bit inv, bit flipped = 0);
    int bad;
    bad = 0;
    for (int r = 0; r < ROWS; r++)
      for (int c = 0; c < CMUX; c++)
        for (int b = 0; b < DW; b++) begin
          if (cells[r][phys_col(
                  b, c
              )] != expected_cell(
                  bg, r, phys_col(b, c), b, iter, inv, flipped
              ))
            bad++;
        end
    check(bad == 0, $sformatf(
          "lane %0d background %0d iteration %0d inv %0d flipped %0d: %0d cells wrong",
          LANE,
          bg,
          iter,
          inv,
          flipped,
          bad
          ));
  endtask

  // Neighborhood record
  task automatic clear_record();
    for (int r = 0; r < ROWS; r++) for (int pc = 0; pc < COLS; pc++) seen[r][pc] = 0;
    reads  = 0;
    writes = 0;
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
        "%s: lane %0d (%0d rows, %0d columns, column mux %0d): %0d of %0d cells with four neighbors saw all 32 combinations in %0d reads",
        bench, LANE, ROWS, COLS, CMUX, complete, inner, reads);
    check(inner > 0 && complete == inner, $sformatf(
          "lane %0d: %0d of %0d cells with four neighbors saw all 32 combinations",
          LANE,
          complete,
          inner
          ));
    check(reads == 96 * depth && writes == 97 * depth && range_errors == 0, $sformatf(
          "lane %0d: %0d reads, %0d writes, %0d out of range, 96N and 97N expected",
          LANE,
          reads,
          writes,
          range_errors
          ));
  endtask
endmodule

// Sequencer stand-in: broadcasts one element at a time to every lane and waits at the barrier
interface tb_lane_seq #(
    parameter int NM = 8
) (
    input logic clk,
    input logic [NM-1:0] lane_tag,
    input logic [NM-1:0] lane_idle
);
  `include "hb_defs.vh"

  logic seq_bc_start = 0;
  logic seq_bc_tag = 0;
  logic seq_bc_run = 0;
  logic seq_bc_abort = 0;
  logic seq_bc_transparent = 0;
  logic seq_bc_log_en = 0;
  logic [HB_EL_OPS_W-1:0] seq_bc_ops = 0;
  logic [HB_PAIR_W-1:0] seq_bc_pair = 0;
  logic [HB_EL_NOPS_W-1:0] seq_bc_nops = 0;
  logic seq_bc_dir = 0;
  logic seq_bc_order = 0;
  logic [HB_EL_AMODE_W-1:0] seq_bc_amode = 0;
  logic [HB_EL_BG_W-1:0] seq_bc_bg = 0;
  logic [15:0] seq_bc_hammer = 1;
  logic [15:0] seq_bc_iter = 0;
  logic [NM-1:0] seq_bc_skip = 0;
  logic [HB_PROG_AW-1:0] seq_bc_elem = 0;
  logic sched_clr_p = 0;

  // Fields that get random values once the start has gone, so a lane that reads them late
  // fails. They are drawn in this order, which keeps each testbench's random sequence.
  localparam int SCRAMBLE_OPS = 1;
  localparam int SCRAMBLE_NOPS = 2;
  localparam int SCRAMBLE_DIR = 4;
  localparam int SCRAMBLE_ORDER = 8;
  localparam int SCRAMBLE_AMODE = 16;
  localparam int SCRAMBLE_BG = 32;
  localparam int SCRAMBLE_HAMMER = 64;
  localparam int SCRAMBLE_ITER = 128;
  localparam int SCRAMBLE_SKIP = 256;
  localparam int SCRAMBLE_PAIR = 512;
  localparam int SCRAMBLE_ALL = 1023;

  task automatic start(logic [23:0] ops, int nops, bit dir, bit order, int amode, int bg,
                       int hammer, int iter, logic [NM-1:0] skip, int index, int scramble,
                       logic [HB_PAIR_W-1:0] pair = 0);
    @(negedge clk);
    seq_bc_tag = !seq_bc_tag;
    seq_bc_ops = ops;
    seq_bc_nops = nops[2:0];
    seq_bc_dir = dir;
    seq_bc_order = order;
    seq_bc_amode = amode[1:0];
    seq_bc_bg = bg[3:0];
    seq_bc_hammer = hammer[15:0];
    seq_bc_iter = iter[15:0];
    seq_bc_skip = skip;
    seq_bc_elem = index[HB_PROG_AW-1:0];
    seq_bc_pair = pair;
    seq_bc_start = 1;
    @(negedge clk);
    seq_bc_start = 0;
    if ((scramble & SCRAMBLE_OPS) != 0) seq_bc_ops = 24'($urandom());
    if ((scramble & SCRAMBLE_NOPS) != 0) seq_bc_nops = 3'($urandom());
    if ((scramble & SCRAMBLE_DIR) != 0) seq_bc_dir = 1'($urandom());
    if ((scramble & SCRAMBLE_ORDER) != 0) seq_bc_order = 1'($urandom());
    if ((scramble & SCRAMBLE_AMODE) != 0) seq_bc_amode = 2'($urandom());
    if ((scramble & SCRAMBLE_BG) != 0) seq_bc_bg = 4'($urandom());
    if ((scramble & SCRAMBLE_HAMMER) != 0) seq_bc_hammer = 16'($urandom());
    if ((scramble & SCRAMBLE_ITER) != 0) seq_bc_iter = 16'($urandom());
    if ((scramble & SCRAMBLE_SKIP) != 0) seq_bc_skip = NM'($urandom());
    if ((scramble & SCRAMBLE_PAIR) != 0) seq_bc_pair = HB_PAIR_W'($urandom());
  endtask

  // With abort_after set, the abort rises that many cycles after the start and is left up
  task automatic barrier(int abort_after = -1);
    for (int n = 1; !((lane_tag == {NM{seq_bc_tag}}) && (&lane_idle)); n++) begin
      if (n == abort_after) seq_bc_abort = 1;
      @(negedge clk);
    end
  endtask

  task automatic clear_results();
    @(negedge clk);
    sched_clr_p = 1;
    @(negedge clk);
    sched_clr_p = 0;
  endtask
endinterface

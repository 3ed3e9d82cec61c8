// Unit test of hb_dgen over a grid of widths, column muxes, layouts, twists and row counts,
// with the partner's generator without neighborhood patterns beside it

package tb_dgen_pkg;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cases_done = 0;
  int reduced_compared = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $display("tb_dgen: FAIL %s", what);
      end
    end
  endfunction

  // Physical column of bit b at column position c (layout rule)
  function automatic int phys_col(int layout, int cmux, int b, int c);
    if (layout == 1 && (b % 2) == 1) return b * cmux + (cmux - 1 - c);
    return b * cmux + c;
  endfunction

  function automatic bit twist(int rule, int r, int pc);
    if (rule == 1) return pc % 2 == 1;
    if (rule == 2) return (pc % 2 == 1) && ((r >> 1) % 2 == 1);
    return 0;
  endfunction

  // Role of a cell in set A (0) or B (1): -1 for a base cell, else subgroup 0 T, 1 B, 2 L, 3 R
  function automatic int npsf_role(int set, int r, int pc);
    int code;
    code = (pc - 3 * r - set) % 8;
    if (code < 0) code += 8;
    return (code % 2 == 1) ? -1 : code / 2;
  endfunction

  // Pattern of step i mod 16 in the order of the reference's Table 4, written out as T B L R
  function automatic bit npsf_subgroup(int i, int subgroup);
    string table_rows[16] = '{
        "0000",
        "0001",
        "0011",
        "0010",
        "0110",
        "0111",
        "0101",
        "0100",
        "1100",
        "1101",
        "1111",
        "1110",
        "1010",
        "1011",
        "1001",
        "1000"
    };
    return table_rows[i%16].getc(subgroup) == "1";
  endfunction

  // Stored value of bit b for one operation, from the background table and the twist rule
  function automatic bit expected_bit(int bg, int r, int pc, int b, int i, bit inv, int rule);
    bit value;
    case (bg)
      1: value = (r + pc) % 2 == 1;
      2: value = r % 2 == 1;
      3: value = pc % 2 == 1;
      4: value = (i == 0 || i > 16) ? 0 : ((b >> (i - 1)) & 1);
      5, 6: begin
        int role;
        role  = npsf_role(bg - 5, r, pc);
        value = (role < 0) ? inv : npsf_subgroup(i, role);
      end
      default: value = 0;
    endcase
    if (bg != 5 && bg != 6) value ^= inv;
    return value ^ twist(rule, r, pc);
  endfunction
endpackage

// One configuration: random and exhaustive operations, each checked one cycle later
module tb_dgen_case #(
    parameter int LABEL = 0,
    parameter int DW = 8,
    parameter int CMUX = 1,
    parameter int RAW = 6,
    parameter int LAYOUT = 0,
    parameter int TWIST = 0,
    parameter int RANDOM_OPS = 3000
) (
    input logic clk,
    input logic rst_n
);
  import tb_dgen_pkg::*;
  `include "hb_defs.vh"

  localparam int CAW = $clog2(CMUX);
  localparam int COL_W = (CAW > 0) ? CAW : 1;
  localparam int ROWS = 1 << RAW;

  logic load = 1'b0;
  logic [RAW-1:0] row = '0;
  logic [COL_W-1:0] col = '0;
  logic inv = 1'b0;
  logic [HB_EL_BG_W-1:0] bg = '0;
  logic [15:0] iter = '0;
  logic [DW-1:0] data_s1;
  logic [DW-1:0] reduced_s1;

  hb_dgen #(
      .DW    (DW),
      .CMUX  (CMUX),
      .RAW   (RAW),
      .COL_W (COL_W),
      .LAYOUT(LAYOUT),
      .TWIST (TWIST)
  ) u_dgen (
      .clk(clk),
      .rst_n(rst_n),
      .agen_load_s0(load),
      .agen_row_s0(row),
      .agen_col_s0(col),
      .agen_inv_s0(inv),
      .lane_bc_bg_s0(bg),
      .lane_bc_iter_s0(iter),
      .dgen_data_s1(data_s1)
  );

  // Partner's generator on the same inputs
  hb_dgen #(
      .DW    (DW),
      .CMUX  (CMUX),
      .RAW   (RAW),
      .COL_W (COL_W),
      .LAYOUT(LAYOUT),
      .TWIST (TWIST),
      .NPSF  (0)
  ) u_reduced (
      .clk(clk),
      .rst_n(rst_n),
      .agen_load_s0(load),
      .agen_row_s0(row),
      .agen_col_s0(col),
      .agen_inv_s0(inv),
      .lane_bc_bg_s0(bg),
      .lane_bc_iter_s0(iter),
      .dgen_data_s1(reduced_s1)
  );

  function automatic logic [DW-1:0] expected_word(int e_bg, int r, int c, int i, bit e_inv);
    logic [DW-1:0] word;
    for (int b = 0; b < DW; b++) begin
      word[b] = expected_bit(e_bg, r, phys_col(LAYOUT, CMUX, b, c), b, i, e_inv, TWIST);
    end
    return word;
  endfunction

  // Drive one issue-stage operation, then compare the registered word
  logic [DW-1:0] held = '0;
  bit held_npsf = 1'b0;
  logic [DW-1:0] held_reduced = '0;

  task automatic apply(bit e_load, int e_bg, int r, int c, int i, bit e_inv, string what);
    logic [DW-1:0] want;
    @(negedge clk);
    load = e_load;
    bg   = 4'(e_bg);
    row  = RAW'(r);
    col  = COL_W'(c);
    iter = 16'(i);
    inv  = e_inv;
    want = e_load ? expected_word(e_bg, r, c, i, e_inv) : held;
    @(negedge clk);
    load = 1'b0;
    check(data_s1 === want, $sformatf(
          "case %0d %s: bg %0d row %0d col %0d iter %0d inv %0d load %0d gives %h, expected %h",
          LABEL,
          what,
          e_bg,
          r,
          c,
          i,
          e_inv,
          e_load,
          data_s1,
          want
          ));
    held = data_s1;

    // The partner's word must match on every other background and be the solid word on these
    if (e_load) held_npsf = (e_bg == 5 || e_bg == 6);
    if (held_npsf) begin
      check(reduced_s1 === (e_load ? expected_word(0, r, c, i, e_inv) : held_reduced), $sformatf(
            "case %0d %s: bg %0d row %0d col %0d iter %0d inv %0d: partner generator gives %h, expected the solid word",
            LABEL,
            what,
            e_bg,
            r,
            c,
            i,
            e_inv,
            reduced_s1
            ));
    end else begin
      reduced_compared++;
      check(reduced_s1 === data_s1, $sformatf(
            "case %0d %s: bg %0d row %0d col %0d iter %0d inv %0d load %0d: partner generator gives %h, full one %h",
            LABEL,
            what,
            e_bg,
            r,
            c,
            i,
            e_inv,
            e_load,
            reduced_s1,
            data_s1
            ));
    end
    held_reduced = reduced_s1;
  endtask

  initial begin
    @(posedge rst_n);
    check(data_s1 === '0, $sformatf("case %0d: word is zero after reset", LABEL));
    check(reduced_s1 === '0, $sformatf("case %0d: partner word is zero after reset", LABEL));

    // Every neighborhood code, step and base value on the first 16 rows
    for (int set = 0; set < 2; set++)
    for (int r = 0; r < ((ROWS < 16) ? ROWS : 16); r++)
    for (int c = 0; c < CMUX; c++)
    for (int i = 0; i < 16; i++)
    for (int b = 0; b < 2; b++) apply(1, 5 + set, r, c, i, b[0], "sweep");

    // Steps past 15 repeat the order
    apply(1, 5, ROWS - 1, CMUX - 1, 16 + 7, 0, "step 23");
    apply(1, 6, ROWS - 1, 0, 16'hFFFF, 1, "step 65535");

    // Random operations of every background, with the register holding while not loaded
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int e_bg;
      int i;
      e_bg = $urandom_range(6, 0);
      i = (e_bg == 4) ? $urandom_range(9, 0) : $urandom_range(65535, 0);
      apply($urandom_range(3, 0) != 0, e_bg, $urandom_range(ROWS - 1, 0), $urandom_range(CMUX - 1, 0
            ), i, 1'($urandom()), "random");
    end

    // Random operations of the other backgrounds, reserved values included
    for (int n = 0; n < RANDOM_OPS / 2; n++) begin
      int e_bg;
      int i;
      do e_bg = $urandom_range(15, 0); while (e_bg == 5 || e_bg == 6);
      i = (e_bg == 4) ? $urandom_range(17, 0) : $urandom_range(65535, 0);
      apply($urandom_range(3, 0) != 0, e_bg, $urandom_range(ROWS - 1, 0), $urandom_range(CMUX - 1, 0
            ), i, 1'($urandom()), "other");
    end
    cases_done++;
  end
endmodule

module tb_dgen;
  import tb_dgen_pkg::*;

  localparam int CASES = 12;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("tb_dgen: watchdog after %0d cycles", cycles);
      $display("tb_dgen: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_dgen: watchdog");
    end
  end

  // Column muxes 1 to 16, both layouts, every twist rule, narrow and odd widths, 4 to 512 rows
  tb_dgen_case #(
      .LABEL(0),
      .DW(8),
      .CMUX(1),
      .RAW(6),
      .LAYOUT(0),
      .TWIST(0)
  ) u_case0 (
      .*
  );
  tb_dgen_case #(
      .LABEL(1),
      .DW(17),
      .CMUX(1),
      .RAW(8),
      .LAYOUT(1),
      .TWIST(2)
  ) u_case1 (
      .*
  );
  tb_dgen_case #(
      .LABEL(2),
      .DW(12),
      .CMUX(2),
      .RAW(6),
      .LAYOUT(1),
      .TWIST(1)
  ) u_case2 (
      .*
  );
  tb_dgen_case #(
      .LABEL(3),
      .DW(13),
      .CMUX(2),
      .RAW(4),
      .LAYOUT(0),
      .TWIST(2)
  ) u_case3 (
      .*
  );
  tb_dgen_case #(
      .LABEL(4),
      .DW(16),
      .CMUX(4),
      .RAW(2),
      .LAYOUT(0),
      .TWIST(2)
  ) u_case4 (
      .*
  );
  tb_dgen_case #(
      .LABEL(5),
      .DW(72),
      .CMUX(4),
      .RAW(7),
      .LAYOUT(1),
      .TWIST(2)
  ) u_case5 (
      .*
  );
  tb_dgen_case #(
      .LABEL(6),
      .DW(8),
      .CMUX(8),
      .RAW(5),
      .LAYOUT(0),
      .TWIST(0)
  ) u_case6 (
      .*
  );
  tb_dgen_case #(
      .LABEL(7),
      .DW(24),
      .CMUX(8),
      .RAW(9),
      .LAYOUT(1),
      .TWIST(1)
  ) u_case7 (
      .*
  );
  tb_dgen_case #(
      .LABEL(8),
      .DW(32),
      .CMUX(16),
      .RAW(9),
      .LAYOUT(0),
      .TWIST(1)
  ) u_case8 (
      .*
  );
  tb_dgen_case #(
      .LABEL(9),
      .DW(9),
      .CMUX(16),
      .RAW(3),
      .LAYOUT(1),
      .TWIST(0)
  ) u_case9 (
      .*
  );
  tb_dgen_case #(
      .LABEL(10),
      .DW(64),
      .CMUX(16),
      .RAW(4),
      .LAYOUT(1),
      .TWIST(2)
  ) u_case10 (
      .*
  );
  tb_dgen_case #(
      .LABEL(11),
      .DW(8),
      .CMUX(2),
      .RAW(2),
      .LAYOUT(1),
      .TWIST(0)
  ) u_case11 (
      .*
  );

  // The test's own role rule against the reference's Fig. 6, a dot for a base cell
  initial begin
    automatic
    string
    figure[2][8] = '{
        '{
            "T.B.L.R.",
            ".R.T.B.L",
            "B.L.R.T.",
            ".T.B.L.R",
            "L.R.T.B.",
            ".B.L.R.T",
            "R.T.B.L.",
            ".L.R.T.B"
        },
        '{
            ".T.B.L.R",
            "L.R.T.B.",
            ".B.L.R.T",
            "R.T.B.L.",
            ".L.R.T.B",
            "T.B.L.R.",
            ".R.T.B.L",
            "B.L.R.T."
        }
    };
    automatic string names = "TBLR";
    for (int set = 0; set < 2; set++)
    for (int r = 0; r < 16; r++)
    for (int pc = 0; pc < 16; pc++) begin
      int  role;
      byte want;
      role = npsf_role(set, r, pc);
      want = figure[set][r%8].getc(pc % 8);
      check((role < 0) ? (want == ".") : (want == names.getc(role)), $sformatf(
            "set %0d row %0d column %0d: role %0d against the figure", set, r, pc, role));
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (cases_done == CASES);
    repeat (2) @(negedge clk);
    $display("tb_dgen: %0d cases, %0d cycles, %0d partner words compared with the full ones",
             cases_done, cycles, reduced_compared);
    check(reduced_compared > 0, "partner words were compared");
    $display("tb_dgen: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_dgen failed");
    $finish;
  end
endmodule

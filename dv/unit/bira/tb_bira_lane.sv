// Unit test of the lane analysis on both spare shapes, checked against a cover search

package tb_bira_pkg;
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
        $display("tb_bira_lane: FAIL %s", what);
      end
    end
  endfunction

  // A deferred word is a failing pair read of a pass that defers them, which the lane keeps
  // out of the analysis and credits like a clean read
  typedef struct {
    int row;
    int col;
    logic [71:0] bits;
    bit deferred;
  } word_t;

  typedef struct {
    int row;
    int data_bit;
  } cell_t;
endpackage

// One spare shape and memory geometry with its own stimulus and checks
module tb_bira_shape #(
    parameter int SR = 2,
    parameter int SC = 2,
    parameter int RAW = 6,
    parameter int CAW = 0,
    parameter int DW = 8,
    parameter int BW = 3,
    parameter int PASSES = 100,
    parameter int LANE = -1,
    parameter string NAME = "shape"
) (
    input logic clk,
    input logic rst_n,
    output logic done
);
  import tb_bira_pkg::*;

  localparam int S = SR + SC;
  localparam int E = 2 * SR * SC;
  localparam int EV = (E > 0) ? E : 1;
  localparam int AW = RAW + CAW;
  localparam int TW = 13;
  localparam int SBW = 7;
  localparam int ROWS = 1 << RAW;
  localparam int DIRECTED = 22;
  // The queue, one extra cycle per step that may change the state, and the pipeline
  localparam int DRAIN_LIMIT = 11 + (2 * E + S + 1) + 4;

  logic sched_bira_clr_p = 1'b0;
  logic bira_en = 1'b0;
  logic [S-1:0] tab_valid = '0;
  logic [S*TW-1:0] tab_target = '0;
  logic lane_cmp_fail_s1 = 1'b0;
  logic lane_cmp_defer_s1 = 1'b0;
  logic [DW-1:0] lane_cmp_bits_s1 = '0;
  logic [AW-1:0] lane_cmp_addr_s1 = '0;
  logic lane_read_p = 1'b0;
  logic lane_credit_clean = 1'b0;
  wire bira_hold;
  wire bira_busy;
  wire bira_fail;
  wire bira_defer;
  wire bira_unrep;
  wire [S-1:0] bira_new_valid;
  wire [S*TW-1:0] bira_new_target;
  wire [EV-1:0] bira_store_valid;
  wire [EV*TW-1:0] bira_store_row;
  wire [EV*SBW-1:0] bira_store_bit;

  // The geometry comes either from the parameters or from a lane of the memory table
  generate
    if (LANE >= 0) begin : g_table
      hb_bira_lane #(
          .LANE(LANE)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .sched_bira_clr_p(sched_bira_clr_p),
          .bira_en(bira_en),
          .tab_valid(tab_valid),
          .tab_target(tab_target),
          .spare_flag({S{1'b0}}),
          .spare_more({S{1'b0}}),
          .lane_read_p(lane_read_p),
          .lane_credit_clean(lane_credit_clean),
          .lane_credit_drop(1'b0),
          .lane_cmp_fail_s1(lane_cmp_fail_s1),
          .lane_cmp_defer_s1(lane_cmp_defer_s1),
          .lane_cmp_bits_s1(lane_cmp_bits_s1),
          .lane_cmp_addr_s1(lane_cmp_addr_s1),
          .bira_hold(bira_hold),
          .bira_busy(bira_busy),
          .bira_fail(bira_fail),
          .bira_defer(bira_defer),
          .bira_unrep(bira_unrep),
          .bira_new_valid(bira_new_valid),
          .bira_new_target(bira_new_target),
          .bira_store_valid(bira_store_valid),
          .bira_store_row(bira_store_row),
          .bira_store_bit(bira_store_bit)
      );
    end else begin : g_explicit
      hb_bira_lane #(
          .RAW(RAW),
          .CAW(CAW),
          .AW(AW),
          .DW(DW),
          .BW(BW),
          .SPARE_ROWS(SR),
          .SPARE_COLS(SC)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .sched_bira_clr_p(sched_bira_clr_p),
          .bira_en(bira_en),
          .tab_valid(tab_valid),
          .tab_target(tab_target),
          .spare_flag({S{1'b0}}),
          .spare_more({S{1'b0}}),
          .lane_read_p(lane_read_p),
          .lane_credit_clean(lane_credit_clean),
          .lane_credit_drop(1'b0),
          .lane_cmp_fail_s1(lane_cmp_fail_s1),
          .lane_cmp_defer_s1(lane_cmp_defer_s1),
          .lane_cmp_bits_s1(lane_cmp_bits_s1),
          .lane_cmp_addr_s1(lane_cmp_addr_s1),
          .bira_hold(bira_hold),
          .bira_busy(bira_busy),
          .bira_fail(bira_fail),
          .bira_defer(bira_defer),
          .bira_unrep(bira_unrep),
          .bira_new_valid(bira_new_valid),
          .bira_new_target(bira_new_target),
          .bira_store_valid(bira_store_valid),
          .bira_store_row(bira_store_row),
          .bira_store_bit(bira_store_bit)
      );
    end
  endgenerate

  wire [S+S*TW+EV+EV*TW+EV*SBW+2:0] results = {
    bira_fail,
    bira_defer,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit
  };

  // Pass under test
  int old_valid[S];
  int old_target[S];
  word_t words[$];
  int pool_rows[$];
  int pool_bits[$];
  string label;
  int unrep_passes = 0;
  int overflow_like = 0;
  int new_spares_seen = 0;
  int stored_seen = 0;
  int max_settle = 0;
  int holds = 0;
  int deferred_seen = 0;

  function automatic bit same_cell(cell_t first, cell_t second);
    return first.row == second.row && first.data_bit == second.data_bit;
  endfunction

  // Cover rules of the specification, written out on their own
  function automatic int old_row_top(int row);
    int top = -1;
    for (int k = 0; k < SR; k++) if (old_valid[k] != 0 && old_target[k] == row) top = k;
    return top;
  endfunction

  function automatic int old_col_top(int data_bit);
    int top = -1;
    for (int j = 0; j < SC; j++) if (old_valid[SR+j] != 0 && old_target[SR+j] == data_bit) top = j;
    return top;
  endfunction

  // A cell is repaired when the spare that serves it is a new one: the highest valid column
  // on its bit, or with no column there, the highest valid row on its row.
  function automatic bit repaired(cell_t one_cell, int rows_new[], int cols_new[]);
    int col_top = -1;
    bit col_is_new = 0;
    int row_top = -1;
    bit row_is_new = 0;
    for (int j = 0; j < SC; j++) begin
      if (old_valid[SR+j] != 0 && old_target[SR+j] == one_cell.data_bit) begin
        col_top = j;
        col_is_new = 0;
      end
      if (cols_new[j] == one_cell.data_bit) begin
        col_top = j;
        col_is_new = 1;
      end
    end
    if (col_top >= 0) return col_is_new;
    for (int k = 0; k < SR; k++) begin
      if (old_valid[k] != 0 && old_target[k] == one_cell.row) begin
        row_top = k;
        row_is_new = 0;
      end
      if (rows_new[k] == one_cell.row) begin
        row_top = k;
        row_is_new = 1;
      end
    end
    return (row_top >= 0) && row_is_new;
  endfunction

  function automatic bit any_col_on(int data_bit, int cols_new[]);
    for (int j = 0; j < SC; j++) begin
      if (old_valid[SR+j] != 0 && old_target[SR+j] == data_bit) return 1;
      if (cols_new[j] == data_bit) return 1;
    end
    return 0;
  endfunction

  // The search is complete because the first open cell must be covered by its row or by its
  // column, and each is tried with the lowest free spare above the old ones on that target.
  // A kind and target can be forbidden (kind 0 row, 1 column) to show that a spare is needed.
  function automatic bit cover_exists(cell_t cells[$], int rows_new[], int cols_new[],
                                      int forbid_kind, int forbid_target);
    int first = -1;
    int pick;
    int rows_try[];
    int cols_try[];
    foreach (cells[index]) begin
      if (!repaired(cells[index], rows_new, cols_new)) begin
        first = index;
        break;
      end
    end
    if (first < 0) return 1;

    if (!any_col_on(cells[first].data_bit, cols_new) &&
        !(forbid_kind == 0 && forbid_target == cells[first].row)) begin
      pick = -1;
      for (int k = SR - 1; k > old_row_top(cells[first].row); k--) begin
        if (old_valid[k] == 0 && rows_new[k] < 0) pick = k;
      end
      if (pick >= 0) begin
        rows_try = rows_new;
        rows_try[pick] = cells[first].row;
        if (cover_exists(cells, rows_try, cols_new, forbid_kind, forbid_target)) return 1;
      end
    end

    if (!(forbid_kind == 1 && forbid_target == cells[first].data_bit)) begin
      pick = -1;
      for (int j = SC - 1; j > old_col_top(cells[first].data_bit); j--) begin
        if (old_valid[SR+j] == 0 && cols_new[j] < 0) pick = j;
      end
      if (pick >= 0) begin
        cols_try = cols_new;
        cols_try[pick] = cells[first].data_bit;
        if (cover_exists(cells, rows_new, cols_try, forbid_kind, forbid_target)) return 1;
      end
    end
    return 0;
  endfunction

  // Stimulus
  function automatic int pick_row();
    if (pool_rows.size() > 0 && $urandom_range(0, 3) != 0)
      return pool_rows[$urandom_range(0, pool_rows.size() - 1)];
    return $urandom_range(0, ROWS - 1);
  endfunction

  function automatic int pick_bit();
    if (pool_bits.size() > 0 && $urandom_range(0, 3) != 0)
      return pool_bits[$urandom_range(0, pool_bits.size() - 1)];
    return $urandom_range(0, DW - 1);
  endfunction

  function automatic void add_cell(int row, int data_bit);
    word_t word;
    word.row = row;
    word.col = $urandom_range(0, (1 << CAW) - 1);
    word.bits = '0;
    word.bits[data_bit] = 1'b1;
    words.push_back(word);
  endfunction

  function automatic void add_row(int row, bit dense);
    word_t word;
    for (int col = 0; col < (1 << CAW) && col < 8; col++) begin
      word.row  = row;
      word.col  = col;
      word.bits = '0;
      for (int b = 0; b < DW; b++) word.bits[b] = dense ? 1'b1 : ($urandom_range(0, 2) == 0);
      if (word.bits[DW-1:0] == '0) word.bits[$urandom_range(0, DW - 1)] = 1'b1;
      words.push_back(word);
    end
  endfunction

  function automatic void add_column(int data_bit, int count);
    int first = $urandom_range(0, ROWS - 1);
    for (int index = 0; index < count && index < ROWS; index++) begin
      add_cell((first + index) % ROWS, data_bit);
    end
  endfunction

  // Two rows and two bits with two cells each, on rows and bits of their own, give eight open
  // cells with no must-repair and a cover that takes every spare
  function automatic void add_full_store(int extra);
    int rows[8];
    int bits[8];
    int base_row = $urandom_range(0, ROWS - 1);
    int base_bit = $urandom_range(0, DW - 1);
    for (int n = 0; n < 8; n++) begin
      rows[n] = (base_row + n * ((ROWS > 8) ? ROWS / 8 : 1)) % ROWS;
      bits[n] = (base_bit + n * ((DW > 8) ? DW / 8 : 1)) % DW;
    end
    add_cell(rows[0], bits[0]);
    add_cell(rows[0], bits[1]);
    add_cell(rows[1], bits[2]);
    add_cell(rows[1], bits[3]);
    add_cell(rows[2], bits[4]);
    add_cell(rows[3], bits[4]);
    add_cell(rows[4], bits[5]);
    add_cell(rows[5], bits[5]);
    shuffle_words();
    if (extra == 1) add_cell(rows[0], bits[6]);
    if (extra == 2) add_cell(rows[6], bits[4]);
    if (extra == 3) add_cell(rows[6], bits[6]);
  endfunction

  // Deferred words on rows and bits of their own or on the failing ones
  function automatic void add_deferred(int count);
    word_t word;
    repeat (count) begin
      word.row = pick_row();
      word.col = $urandom_range(0, (1 << CAW) - 1);
      word.bits = '0;
      repeat ($urandom_range(1, 3)) word.bits[pick_bit()] = 1'b1;
      word.deferred = 1'b1;
      words.push_back(word);
    end
  endfunction

  function automatic void shuffle_words();
    word_t swap;
    for (int index = words.size() - 1; index > 0; index--) begin
      int other = $urandom_range(0, index);
      swap = words[index];
      words[index] = words[other];
      words[other] = swap;
    end
  endfunction

  function automatic void make_pools();
    pool_rows.delete();
    pool_bits.delete();
    repeat ($urandom_range(1, 6)) pool_rows.push_back($urandom_range(0, ROWS - 1));
    repeat ($urandom_range(1, 6)) pool_bits.push_back($urandom_range(0, DW - 1));
  endfunction

  // Old spares, often on the rows and bits that will fail
  function automatic void make_old_table();
    for (int s = 0; s < S; s++) begin
      old_valid[s]  = 0;
      old_target[s] = 0;
    end
    if ($urandom_range(0, 2) != 0) return;
    for (int s = 0; s < S; s++) begin
      old_valid[s] = ($urandom_range(0, 9) < 3);
      old_target[s] = (s < SR) ? pick_row() : pick_bit();
    end
    if ($urandom_range(0, 5) == 0 && SR > 1) old_target[1] = old_target[0];
    if ($urandom_range(0, 5) == 0 && SC > 1) old_target[SR+1] = old_target[SR];
  endfunction

  function automatic void make_random_pass();
    int kind = $urandom_range(0, 16);
    word_t word;
    make_pools();
    make_old_table();
    words.delete();
    case (kind)
      0: begin
        label = "scattered cells";
        repeat ($urandom_range(1, 12)) add_cell(pick_row(), pick_bit());
      end
      1: begin
        label = "whole row";
        add_row(pick_row(), $urandom_range(0, 1));
        repeat ($urandom_range(0, 3)) add_cell(pick_row(), pick_bit());
      end
      2: begin
        label = "whole column";
        add_column(pick_bit(), $urandom_range(2, 24));
        repeat ($urandom_range(0, 3)) add_cell(pick_row(), pick_bit());
      end
      3: begin
        int row0 = $urandom_range(0, ROWS - 1);
        int bit0 = $urandom_range(0, DW - 1);
        label = "cluster";
        for (int r = 0; r < 3; r++)
          for (int b = 0; b < 3; b++)
            if ($urandom_range(0, 1) == 0) add_cell((row0 + r) % ROWS, (bit0 + b) % DW);
        if (words.size() == 0) add_cell(row0, bit0);
      end
      4: begin
        label = "repeated cells";
        repeat ($urandom_range(1, 4)) add_cell(pick_row(), pick_bit());
        repeat ($urandom_range(4, 20)) words.push_back(words[$urandom_range(0, words.size() - 1)]);
      end
      5: begin
        label = "multi-bit words";
        repeat ($urandom_range(1, 10)) begin
          word.row  = pick_row();
          word.col  = $urandom_range(0, (1 << CAW) - 1);
          word.bits = '0;
          repeat ($urandom_range(1, 6)) word.bits[pick_bit()] = 1'b1;
          words.push_back(word);
        end
      end
      6: begin
        label = "rows, columns and noise";
        repeat ($urandom_range(0, 2)) add_row(pick_row(), $urandom_range(0, 1));
        repeat ($urandom_range(0, 2)) add_column(pick_bit(), $urandom_range(3, 12));
        repeat ($urandom_range(0, 3)) add_cell(pick_row(), pick_bit());
        if (words.size() == 0) add_cell(pick_row(), pick_bit());
      end
      7: begin
        int count = (E > 1) ? $urandom_range(E - 1, E + 2) : $urandom_range(1, 3);
        label = "store overflow";
        for (int index = 0; index < count; index++) begin
          add_cell((index * 7 + 3) % ROWS, (index * 5 + 1) % DW);
        end
      end
      8: begin
        label = "dense random words";
        repeat ($urandom_range(1, 6)) begin
          word.row  = pick_row();
          word.col  = $urandom_range(0, (1 << CAW) - 1);
          word.bits = {$urandom(), $urandom(), $urandom()};
          for (int b = DW; b < 72; b++) word.bits[b] = 1'b0;
          if (word.bits[DW-1:0] == '0) word.bits[0] = 1'b1;
          words.push_back(word);
        end
      end
      9: begin
        label = "fails on old spares";
        for (int s = 0; s < S; s++) begin
          old_valid[s] = ($urandom_range(0, 1) == 0);
          old_target[s] = (s < SR) ? pick_row() : pick_bit();
        end
        for (int s = 0; s < SR; s++) if (old_valid[s] != 0) add_cell(old_target[s], pick_bit());
        for (int s = SR; s < S; s++) if (old_valid[s] != 0) add_cell(pick_row(), old_target[s]);
        repeat ($urandom_range(0, 3)) add_cell(pick_row(), pick_bit());
      end
      13, 14: begin
        label = "full store";
        if (E >= 8 && ROWS >= 8) add_full_store($urandom_range(0, 3));
        else add_cell(pick_row(), pick_bit());
      end
      11, 12: begin
        // Few rows and bits in many words, so must-repair thresholds and re-checks meet often
        label = "dense small map";
        pool_rows.delete();
        pool_bits.delete();
        repeat ($urandom_range(2, 5)) pool_rows.push_back($urandom_range(0, ROWS - 1));
        repeat ($urandom_range(2, 5)) pool_bits.push_back($urandom_range(0, DW - 1));
        repeat ($urandom_range(4, 30)) begin
          word.row  = pool_rows[$urandom_range(0, pool_rows.size() - 1)];
          word.col  = $urandom_range(0, (1 << CAW) - 1);
          word.bits = '0;
          repeat ($urandom_range(1, 3)) word.bits[pool_bits[$urandom_range(0, pool_bits.size() - 1)]] = 1'b1;
          words.push_back(word);
        end
      end
      default: begin
        // Cells only on as many rows and bits as there are spares, so a cover exists
        int rows_used = $urandom_range(0, SR);
        int bits_used = $urandom_range(0, SC);
        int map_rows[$];
        int map_bits[$];
        label = "repairable map";
        repeat (rows_used) map_rows.push_back($urandom_range(0, ROWS - 1));
        repeat (bits_used) map_bits.push_back($urandom_range(0, DW - 1));
        if (map_rows.size() == 0 && map_bits.size() == 0) map_rows.push_back(pick_row());
        repeat ($urandom_range(1, 24)) begin
          if (map_bits.size() == 0 || (map_rows.size() > 0 && $urandom_range(0, 1) == 0)) begin
            word.row = map_rows[$urandom_range(0, map_rows.size() - 1)];
            word.col = $urandom_range(0, (1 << CAW) - 1);
            word.bits = '0;
            repeat ($urandom_range(1, 4)) word.bits[$urandom_range(0, DW - 1)] = 1'b1;
            words.push_back(word);
          end else begin
            add_cell($urandom_range(0, ROWS - 1), map_bits[$urandom_range(0, map_bits.size() - 1)]);
          end
        end
      end
    endcase
    if ($urandom_range(0, 3) == 0) add_deferred($urandom_range(1, 12));
    shuffle_words();
  endfunction

  // Directed passes
  function automatic void set_old(int s, int target);
    old_valid[s]  = 1;
    old_target[s] = target;
  endfunction

  function automatic void clear_old();
    for (int s = 0; s < S; s++) begin
      old_valid[s]  = 0;
      old_target[s] = 0;
    end
  endfunction

  function automatic void make_directed_pass(int index);
    word_t word;
    clear_old();
    words.delete();
    pool_rows.delete();
    pool_bits.delete();
    case (index)
      0: begin
        label = "one cell";
        add_cell(3, DW - 1);
      end
      1: begin
        label = "one whole row";
        add_row(5, 1);
      end
      2: begin
        label = "one whole column";
        add_column(1, 20);
      end
      3: begin
        label = "two rows and two columns";
        add_row(1, 1);
        add_row(9 % ROWS, 0);
        add_column(2, 6);
        add_column(DW - 2, 5);
        shuffle_words();
      end
      4: begin
        label = "eight scattered cells";
        for (int n = 0; n < 8; n++) add_cell((n * 3 + 1) % ROWS, (n * 5 + 2) % DW);
      end
      5: begin
        label = "nine scattered cells";
        for (int n = 0; n < 9; n++) add_cell((n * 3 + 1) % ROWS, (n * 5 + 2) % DW);
      end
      6: begin
        // Re-checks chain row, column, row, column after the last word
        label = "chain of re-checks";
        add_cell(1, 0);
        add_cell(2 % ROWS, 0);
        add_cell(3 % ROWS, 1);
        add_cell(3 % ROWS, 2);
        add_cell(4 % ROWS, 3);
        word.row  = 5 % ROWS;
        word.col  = 0;
        word.bits = '0;
        word.bits[4] = 1'b1;
        word.bits[5] = 1'b1;
        word.bits[6] = 1'b1;
        words.push_back(word);
      end
      7: begin
        label = "faulty old row 0";
        set_old(0, 6);
        add_cell(6, 1);
        add_cell(6, 2);
      end
      8: begin
        label = "faulty old column 0";
        if (SC > 0) set_old(SR, 3);
        add_cell(1, 3);
        add_cell(7 % ROWS, 3);
      end
      9: begin
        label = "faulty old column 1";
        if (SC > 1) set_old(SR + 1, 3);
        add_cell(1, 3);
      end
      10: begin
        label = "faulty top old row";
        set_old(SR - 1, 4);
        add_cell(4, 0);
        add_cell(4, 5 % DW);
      end
      11: begin
        label = "repeated cell";
        repeat (20) add_cell(2, 1);
      end
      12: begin
        label = "two failing rows";
        add_cell(2, 0);
        add_cell(3, 0);
      end
      13: begin
        label = "must-repair before the store fills";
        for (int n = 0; n < 4; n++) begin
          add_cell(1, (n * 2 + 1) % DW);
          add_cell(6, (n * 2 + 2) % DW);
        end
        for (int n = 0; n < 3; n++) begin
          add_cell((n + 2) % ROWS, 0);
          add_cell((n + 2) % ROWS, DW - 1);
        end
        shuffle_words();
      end
      14: begin
        // After the last word a column is taken, then a row with the column it forces, then a row
        label = "three-step chain";
        add_cell(1, 0);
        add_cell(2, 0);
        add_cell(3, 1);
        add_cell(3, 2);
        add_cell(6, 4);
        add_cell(7, 4);
        add_cell(4, 3);
        add_cell(5, 0);
      end
      15, 16, 17, 18: begin
        label = $sformatf("full store, extra %0d", index - 15);
        if (E >= 8) add_full_store(index - 15);
        else add_cell(1, 1);
      end
      20: begin
        // Far more back-to-back than the lane has credits, which must not hold it
        label = "deferred words only";
        add_deferred(40);
      end
      21: begin
        label = "one cell among deferred words";
        add_deferred(12);
        add_cell(3, 1);
        shuffle_words();
      end
      default: begin
        label = "old spares without fails";
        set_old(0, 1);
        if (SC > 0) set_old(SR, 1);
        add_cell(2, 2);
      end
    endcase
  endfunction

  // Drive one pass and check it
  task automatic run_pass(bit enable);
    int rows_new[];
    int cols_new[];
    cell_t cells[$];
    cell_t stored[$];
    cell_t one_cell;
    bit seen;
    bit truth;
    bit view;
    logic [S+S*TW+EV+EV*TW+EV*SBW+2:0] snapshot;
    int settle;
    int cell_words = 0;
    int deferred_words = 0;
    int holds_before = holds;

    foreach (words[index]) begin
      if (words[index].deferred) deferred_words++;
      else cell_words++;
    end

    // Start of pass
    @(negedge clk);
    for (int s = 0; s < S; s++) begin
      tab_valid[s] = (old_valid[s] != 0);
      tab_target[s*TW+:TW] = old_target[s];
    end
    bira_en = enable;
    sched_bira_clr_p = 1'b1;
    @(negedge clk);
    sched_bira_clr_p = 1'b0;

    // Fails at full rate with random gaps of clean reads and noise on the record. Every read
    // here compares in the cycle it issues, and none issues while the unit holds.
    foreach (words[index]) begin
      int gap = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : 0;
      repeat (gap) begin
        lane_cmp_fail_s1 = 1'b0;
        lane_cmp_defer_s1 = 1'b0;
        lane_read_p = !bira_hold;
        lane_credit_clean = !bira_hold;
        lane_cmp_bits_s1 = {$urandom(), $urandom(), $urandom()};
        lane_cmp_addr_s1 = $urandom();
        @(negedge clk);
      end
      while (bira_hold) begin
        lane_cmp_fail_s1 = 1'b0;
        lane_cmp_defer_s1 = 1'b0;
        lane_read_p = 1'b0;
        lane_credit_clean = 1'b0;
        holds++;
        @(negedge clk);
      end
      lane_cmp_fail_s1 = !words[index].deferred;
      lane_cmp_defer_s1 = words[index].deferred;
      lane_read_p = 1'b1;
      lane_credit_clean = words[index].deferred;
      lane_cmp_bits_s1 = words[index].bits[DW-1:0];
      lane_cmp_addr_s1 = AW'((words[index].row << CAW) | words[index].col);
      @(negedge clk);
    end
    lane_cmp_fail_s1 = 1'b0;
    lane_cmp_defer_s1 = 1'b0;
    lane_read_p = 1'b0;
    lane_credit_clean = 1'b0;
    lane_cmp_bits_s1 = '0;
    if (cell_words == 0)
      check(holds == holds_before, $sformatf("%s %s: held %0d cycles on deferred words only", NAME,
                                             label, holds - holds_before));

    // The unit drains its queue at one word per cycle and one more per step that changes
    // the state, and the results are final once it is no longer busy
    settle = 0;
    while (bira_busy && settle < DRAIN_LIMIT) begin
      @(negedge clk);
      settle++;
    end
    check(!bira_busy, $sformatf("%s %s: busy for %0d cycles after the last fail", NAME, label,
                                settle));
    snapshot = results;
    for (int wait_cycle = 0; wait_cycle < 10; wait_cycle++) begin
      @(negedge clk);
      check(results == snapshot, $sformatf("%s %s: result changed %0d cycles after busy fell",
                                           NAME, label, wait_cycle + 1));
      check(!bira_busy, $sformatf("%s %s: busy again after it fell", NAME, label));
    end

    // The allocator then writes the new spares and others into the table, and the results
    // must still hold until the next pass
    for (int s = 0; s < S; s++) begin
      if (bira_new_valid[s] || $urandom_range(0, 2) == 0) begin
        tab_valid[s] = 1'b1;
        tab_target[s*TW+:TW] = bira_new_valid[s] ? bira_new_target[s*TW+:TW] : TW'($urandom());
      end
    end
    repeat (4) begin
      @(negedge clk);
      check(results == snapshot, $sformatf("%s %s: results changed after the table was written",
                                           NAME, label));
    end
    if (settle > max_settle) max_settle = settle;

    // Fail cells of the pass, none from a deferred word
    foreach (words[index]) begin
      if (words[index].deferred) continue;
      for (int b = 0; b < DW; b++) begin
        if (words[index].bits[b]) begin
          one_cell.row = words[index].row;
          one_cell.data_bit = b;
          seen = 0;
          foreach (cells[other]) if (same_cell(cells[other], one_cell)) seen = 1;
          if (!seen) cells.push_back(one_cell);
        end
      end
    end

    if (!enable) begin
      check(!bira_fail && !bira_defer && !bira_unrep && bira_new_valid == '0 &&
            bira_store_valid == '0, $sformatf("%s %s: analysis off but results set", NAME, label));
      return;
    end
    deferred_seen += deferred_words;
    check(bira_fail == (cell_words > 0), $sformatf("%s %s: fail flag %0b", NAME, label,
                                                   bira_fail));
    check(bira_defer == (deferred_words > 0), $sformatf("%s %s: deferral flag %0b", NAME, label,
                                                        bira_defer));

    rows_new = new[SR];
    cols_new = new[SC];
    foreach (rows_new[k]) rows_new[k] = -1;
    foreach (cols_new[j]) cols_new[j] = -1;
    truth = cover_exists(cells, rows_new, cols_new, -1, -1);

    if (bira_unrep) begin
      unrep_passes++;
      check(!truth, $sformatf("%s %s: unrepairable flagged, but a cover exists", NAME, label));
      return;
    end

    // New spares
    for (int s = 0; s < S; s++) begin
      int target = bira_new_target[s*TW+:TW];
      if (!bira_new_valid[s]) continue;
      new_spares_seen++;
      check(old_valid[s] == 0, $sformatf("%s %s: old entry %0d reused", NAME, label, s));
      if (s < SR) begin
        rows_new[s] = target;
        check(s > old_row_top(target), $sformatf("%s %s: row %0d not above the old rows of %0d",
                                                 NAME, label, s, target));
        for (int k = 0; k < s; k++) begin
          check(!(old_valid[k] == 0 && !bira_new_valid[k] && k > old_row_top(target)),
                $sformatf("%s %s: row %0d taken while lower row %0d was free", NAME, label, s, k));
        end
      end else begin
        cols_new[s-SR] = target;
        check(target < DW, $sformatf("%s %s: column %0d target %0d", NAME, label, s, target));
        check(s - SR > old_col_top(target), $sformatf(
              "%s %s: column %0d not above the old columns of %0d", NAME, label, s, target));
        for (int j = 0; j < s - SR; j++) begin
          check(!(old_valid[SR+j] == 0 && !bira_new_valid[SR+j] && j > old_col_top(target)),
                $sformatf("%s %s: column %0d taken while lower column %0d was free", NAME, label,
                          s, j));
        end
      end
      for (int other = 0; other < s; other++) begin
        check(!(bira_new_valid[other] && (other < SR) == (s < SR) &&
                bira_new_target[other*TW+:TW] == target),
              $sformatf("%s %s: spares %0d and %0d share target %0d", NAME, label, other, s,
                        target));
      end
    end

    // Every new spare is needed by every cover
    if (truth) begin
      for (int s = 0; s < S; s++) begin
        int empty_rows[] = new[SR];
        int empty_cols[] = new[SC];
        if (!bira_new_valid[s]) continue;
        foreach (empty_rows[k]) empty_rows[k] = -1;
        foreach (empty_cols[j]) empty_cols[j] = -1;
        check(!cover_exists(cells, empty_rows, empty_cols, (s < SR) ? 0 : 1,
                            bira_new_target[s*TW+:TW]), $sformatf(
              "%s %s: spare %0d on %0d was not a must-repair", NAME, label, s,
              bira_new_target[s*TW+:TW]));
      end
    end

    // Store
    for (int e = 0; e < E; e++) begin
      if (!bira_store_valid[e]) continue;
      one_cell.row = bira_store_row[e*TW+:TW];
      one_cell.data_bit = bira_store_bit[e*SBW+:SBW];
      seen = 0;
      foreach (cells[index]) if (same_cell(cells[index], one_cell)) seen = 1;
      check(seen, $sformatf("%s %s: stored cell (%0d, %0d) never failed", NAME, label, one_cell.row,
                            one_cell.data_bit));
      check(!repaired(one_cell, rows_new, cols_new), $sformatf(
            "%s %s: stored cell (%0d, %0d) is already covered", NAME, label, one_cell.row,
            one_cell.data_bit));
      foreach (stored[index]) begin
        check(!same_cell(stored[index], one_cell), $sformatf("%s %s: cell (%0d, %0d) stored twice", NAME, label,
                                               one_cell.row, one_cell.data_bit));
      end
      stored.push_back(one_cell);
    end
    stored_seen += stored.size();
    if (stored.size() == E && E > 0) overflow_like++;

    // Nothing lost
    foreach (cells[index]) begin
      seen = repaired(cells[index], rows_new, cols_new);
      foreach (stored[other]) if (same_cell(stored[other], cells[index])) seen = 1;
      check(seen, $sformatf("%s %s: cell (%0d, %0d) neither covered nor stored", NAME, label,
                            cells[index].row, cells[index].data_bit));
    end

    // No must-repair is left undone, so every stored row fits the free columns, every stored
    // bit fits the free rows, and each stored cell could still take either kind
    begin
      int rows_free = 0;
      int cols_free = 0;
      for (int k = 0; k < SR; k++) if (old_valid[k] == 0 && !bira_new_valid[k]) rows_free++;
      for (int j = 0; j < SC; j++) if (old_valid[SR+j] == 0 && !bira_new_valid[SR+j]) cols_free++;
      foreach (stored[index]) begin
        int in_row = 0;
        int on_bit = 0;
        bit row_ok = 0;
        bit col_ok = 0;
        foreach (stored[other]) begin
          if (stored[other].row == stored[index].row) in_row++;
          if (stored[other].data_bit == stored[index].data_bit) on_bit++;
        end
        for (int k = old_row_top(stored[index].row) + 1; k < SR; k++)
          if (old_valid[k] == 0 && !bira_new_valid[k]) row_ok = 1;
        for (int j = old_col_top(stored[index].data_bit) + 1; j < SC; j++)
          if (old_valid[SR+j] == 0 && !bira_new_valid[SR+j]) col_ok = 1;
        check(in_row <= cols_free && on_bit <= rows_free && row_ok && col_ok &&
              old_col_top(stored[index].data_bit) < 0, $sformatf(
              "%s %s: stored cell (%0d, %0d) is a must-repair left undone", NAME, label,
              stored[index].row, stored[index].data_bit));
      end
    end

    // The allocator's view decides exactly as the whole fail map does
    view = cover_exists(stored, rows_new, cols_new, -1, -1);
    check(view == truth, $sformatf("%s %s: cover from the results %0b, from all cells %0b", NAME,
                                   label, view, truth));
  endtask

  initial begin
    int scale;
    done = 1'b0;
    wait (rst_n);
    repeat (2) @(negedge clk);
    for (int index = 0; index < DIRECTED; index++) begin
      make_directed_pass(index);
      run_pass(1'b1);
    end
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    for (int pass = 0; pass < PASSES * scale; pass++) begin
      make_random_pass();
      run_pass($urandom_range(0, 19) != 0);
    end
    $display("tb_bira_lane: %s %0d passes, %0d unrepairable, %0d new spares, %0d stored cells, %0d full stores, busy at most %0d cycles, %0d held cycles, %0d deferred words",
             NAME, PASSES * scale + DIRECTED, unrep_passes, new_spares_seen, stored_seen, overflow_like,
             max_settle, holds, deferred_seen);
    done = 1'b1;
  end
endmodule

module tb_bira_lane;
  import tb_bira_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int TABLE_LANE = 8;

  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  wire [7:0] done;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_bira_lane: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_bira_lane: watchdog");
    end
  end

  // Large-build shape on several geometries, small-build shape on two
  tb_bira_shape #(
      .SR(2),
      .SC(2),
      .RAW(9),
      .CAW(4),
      .DW(72),
      .BW(7),
      .PASSES(400),
      .NAME("2r2c 72b")
  ) u_wide (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[0])
  );

  tb_bira_shape #(
      .SR(2),
      .SC(2),
      .RAW(6),
      .CAW(0),
      .DW(8),
      .BW(3),
      .PASSES(400),
      .NAME("2r2c 8b")
  ) u_narrow (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[1])
  );

  tb_bira_shape #(
      .SR(2),
      .SC(2),
      .RAW(7),
      .CAW(2),
      .DW(39),
      .BW(6),
      .PASSES(400),
      .NAME("2r2c 39b")
  ) u_odd (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[2])
  );

  tb_bira_shape #(
      .SR(2),
      .SC(2),
      .RAW(3),
      .CAW(4),
      .DW(12),
      .BW(4),
      .PASSES(400),
      .NAME("2r2c 8 rows")
  ) u_few_rows (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[3])
  );

  tb_bira_shape #(
      .SR(2),
      .SC(2),
      .RAW(8),
      .CAW(3),
      .DW(64),
      .BW(6),
      .PASSES(400),
      .NAME("2r2c 64b")
  ) u_64 (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[4])
  );

  tb_bira_shape #(
      .SR(1),
      .SC(0),
      .RAW(6),
      .CAW(2),
      .DW(72),
      .BW(7),
      .PASSES(200),
      .NAME("1r 72b")
  ) u_small_wide (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[5])
  );

  tb_bira_shape #(
      .SR(1),
      .SC(0),
      .RAW(7),
      .CAW(0),
      .DW(8),
      .BW(3),
      .PASSES(200),
      .NAME("1r 8b")
  ) u_small_narrow (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[6])
  );

  tb_bira_shape #(
      .SR(HB_SPARE_ROWS),
      .SC(HB_SPARE_COLS),
      .RAW(int'(HB_MEM_RAW[16*TABLE_LANE+:16])),
      .CAW(int'(HB_MEM_CAW[16*TABLE_LANE+:16])),
      .DW(int'(HB_MEM_WIDTH[16*TABLE_LANE+:16])),
      .BW(int'(HB_MEM_BW[16*TABLE_LANE+:16])),
      .PASSES(200),
      .LANE(TABLE_LANE),
      .NAME("table lane 8")
  ) u_table (
      .clk (clk),
      .rst_n(rst_n),
      .done(done[7])
  );

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (done == '1);
    $display("tb_bira_lane: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bira_lane failed");
    $finish;
  end
endmodule

// Unit test of hb_agen on every memory of the large and small builds

package tb_agen_pkg;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int issue_copies = 0;
  int held_cycles = 0;
  int held_elements = 0;
  int credit_held_cycles = 0;
  int credit_spends = 0;
  int partner_pairs = 0;
  int lone_pairs = 0;
  int partner_copies = 0;

  // Hold plans of the analysis hold
  localparam int HOLD_NONE = 0;
  localparam int HOLD_POINTS = 1;
  localparam int HOLD_EVERY_READ = 2;
  localparam int HOLD_RANDOM = 3;

  // Slot kinds of the expected issue stream
  localparam int SLOT_OP = 0;
  localparam int SLOT_GAP = 1;
  localparam int SLOT_CW = 2;

  // Log credits that the checkers return at most, counting those on the way
  localparam int CREDIT_CAP = 3;

  typedef struct packed {
    logic [1:0]  kind;
    logic        rd;
    logic        wr;
    logic        inv;
    logic [15:0] row;
    logic [15:0] col;
    logic        pair_op;
    logic        pair;
    logic        pform;
    logic [15:0] prow;
    logic [15:0] pcol;
  } slot_t;

  function automatic void fail(string what);
    failed++;
    if (reported < 40) begin
      reported++;
      $display("tb_agen: FAIL %s", what);
    end
  endfunction
endpackage

// Expected stream of one memory, built from the address sequence rules at each start
module tb_agen_check #(
    parameter int LABEL = 0,
    parameter int ROWS = 64,
    parameter int CMUX = 1,
    parameter int RAW = 6,
    parameter int CAW = 0,
    parameter int AW = 6,
    parameter int WBG = 4,
    parameter int RLAT = 1,
    parameter int TWO_PORT = 0,
    parameter logic [63:0] APERM = 0,
    parameter logic [15:0] AINV = 0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic tag,
    input logic abort,
    input logic act,
    input logic [23:0] ops,
    input logic [2:0] nops,
    input logic [4:0] pair,
    input logic dir,
    input logic order,
    input logic [1:0] amode,
    input logic [15:0] hammer,
    input logic [15:0] iter,
    input logic [1:0] bound,
    input logic [1:0] hold_plan,
    input logic hold_start,
    input logic log_live,
    input logic [5:0] credit_free,
    output logic hold,
    output logic credit_ret,
    output logic credit_clean,
    output logic credit_drop,
    input logic valid_s1,
    input logic rd_s1,
    input logic wr_s1,
    input logic cw_s1,
    input logic inv_s1,
    input logic [15:0] row_s1,
    input logic [15:0] col_s1,
    input logic [AW-1:0] addr_s1,
    input logic pair_s1,
    input logic pform_s1,
    input logic [AW-1:0] paddr_s1,
    input logic read_p,
    input logic busy,
    input logic agen_tag,
    input logic agen_hold
);
  import tb_agen_pkg::*;

  localparam int DEPTH = ROWS * CMUX;

  slot_t expected[$];
  int position;
  bit running;
  bit element_bad;
  bit abort_seen;
  bit visited[DEPTH];
  int visits;
  bit full_sweep;
  logic element_tag;

  // Analysis hold, planned per slot of the expected stream
  int hold_left[$];
  int turn_slots[$];
  int element_held;
  logic plan_hold = 1'b0;
  logic hold_q = 1'b0;
  assign hold = plan_hold || hold_start;

  // Log credits, modelled one cycle behind the issue decision like the hold
  logic live_q = 1'b0;
  int free_q = 0;
  int back_q = 0;
  int credit = 0;
  logic read_p_q = 1'b0;
  bit credit_bad = 0;
  initial begin
    credit_ret = 1'b0;
    credit_clean = 1'b0;
    credit_drop = 1'b0;
  end

  function automatic int pin_address(int row, int col);
    int phys;
    int pin;
    phys = row * CMUX + col;
    pin = 0;
    for (int k = 0; k < AW; k++) pin |= (((phys >> APERM[4*k+:4]) & 1) ^ AINV[k]) << k;
    return pin;
  endfunction

  function automatic void build();
    int rows_list[$];
    int seq_row[$];
    int seq_col[$];
    int t;
    int count;
    expected.delete();
    turn_slots.delete();
    t = iter;
    if (amode == 0) begin
      for (int r = 0; r < ROWS; r++) rows_list.push_back(r);
    end else if (t < ROWS) begin
      if (amode == 1) rows_list.push_back(t);
      else begin
        if (t >= 1) rows_list.push_back(t - 1);
        if (t + 1 < ROWS) rows_list.push_back(t + 1);
      end
    end
    if (!act || abort) return;
    if (bound == 1 && t >= ROWS) return;
    if (bound == 2 && t >= WBG) return;

    // Up order first, reversed for down
    if (amode == 0 && order) begin
      for (int c = 0; c < CMUX; c++)
      foreach (rows_list[i]) begin
        seq_row.push_back(rows_list[i]);
        seq_col.push_back(c);
      end
    end else begin
      foreach (rows_list[i])
      for (int c = 0; c < CMUX; c++) begin
        seq_row.push_back(rows_list[i]);
        seq_col.push_back(c);
      end
    end
    count = seq_row.size();
    for (int n = 0; n < count; n++) begin
      int index;
      index = dir ? count - 1 - n : n;
      for (int h = 0; h < ((hammer == 0) ? 1 : hammer); h++) begin
        if (h > 0) turn_slots.push_back(expected.size());
        for (int k = 0; k <= nops; k++) begin
          slot_t slot;
          logic [1:0] kind;
          kind = ops[3*k+1+:2];
          slot = '0;
          slot.row = seq_row[index];
          slot.col = seq_col[index];
          slot.inv = ops[3*k];
          slot.kind = SLOT_OP;
          slot.wr = (kind == 0);
          slot.rd = (kind != 0);
          if (kind == 3) begin
            int prow;
            int pcol;
            prow = pair[1:0];
            pcol = pair[2];
            slot.pair_op = 1'b1;
            slot.pform = ops[3*k];
            slot.inv = pair[3];
            slot.prow = seq_row[index] + prow;
            slot.pcol = (seq_col[index] + pcol) % CMUX;
            slot.pair = (TWO_PORT != 0) && (seq_row[index] + prow < ROWS) &&
                !(prow == 0 && (pcol == 0 || CMUX == 1));
            slot.rd = !slot.pform || slot.pair;
            slot.wr = slot.pform || slot.pair;
          end
          expected.push_back(slot);
          if (kind == 2) begin
            for (int g = 1; g < RLAT; g++) begin
              slot.kind = SLOT_GAP;
              expected.push_back(slot);
            end
            slot.kind = SLOT_CW;
            expected.push_back(slot);
          end
        end
      end
    end
  endfunction

  function automatic bit is_read(int index);
    return index < expected.size() && expected[index].kind == SLOT_OP && expected[index].rd;
  endfunction

  // Cycles to hold before each slot. Holds on writes, gaps and the write half of an RWC must
  // be ignored, so the random plan puts them on any slot.
  function automatic void plan();
    int reads[$];
    hold_left.delete();
    foreach (expected[i]) begin
      hold_left.push_back(0);
      if (is_read(i)) reads.push_back(i);
    end
    if (reads.size() == 0) return;
    case (hold_plan)
      HOLD_POINTS: begin
        hold_left[reads[0]] = 3;
        hold_left[reads[reads.size()/2]] = 2;
        hold_left[reads[reads.size()-1]] = 4;
        foreach (turn_slots[i]) hold_left[turn_slots[i]] = 2;
        if (reads.size() > 3) begin
          hold_left[reads[1]] = 1;
          hold_left[reads[2]] = 1;
        end
      end
      HOLD_EVERY_READ: foreach (reads[i]) hold_left[reads[i]] = 1;
      HOLD_RANDOM:
      foreach (hold_left[i]) hold_left[i] = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 1) : 0;
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    bit stall;
    bit credit_stall;
    bit want_log_hold;
    bit spend;
    int next;
    int room;
    credit_stall = live_q && credit == 0;
    want_log_hold = running && credit_stall && !abort_seen && is_read(position);
    spend = 0;
    if (rst_n && !credit_bad && agen_hold !== want_log_hold) begin
      fail($sformatf("memory %0d: agen_hold %b at slot %0d with %0d credits, expected %b", LABEL,
                     agen_hold, position, credit, want_log_hold));
      running = 0;
      credit_bad = 1;
    end
    if (running) begin
      if ((hold_q || credit_stall) && !abort_seen && is_read(position)) begin
        // Held before a read: nothing issues, the position stays and the tag is not back
        held_cycles++;
        element_held++;
        if (credit_stall) credit_held_cycles++;
        if (valid_s1 !== 1'b0 || agen_tag === element_tag) begin
          fail($sformatf("memory %0d slot %0d of %0d issued or ended while held", LABEL, position,
                         expected.size()));
          running = 0;
        end
      end else if (position < expected.size() && !(abort_seen && expected[position].kind == SLOT_OP)) begin
        slot_t slot;
        bit issue;
        slot  = expected[position];
        issue = (slot.kind != SLOT_GAP);
        spend = (slot.kind == SLOT_OP) && slot.rd;
        if (valid_s1 !== issue) element_bad = 1;
        if (issue) begin
          if (rd_s1 !== (slot.kind == SLOT_OP && slot.rd)) element_bad = 1;
          if (wr_s1 !== (slot.kind == SLOT_OP && slot.wr)) element_bad = 1;
          if (cw_s1 !== (slot.kind == SLOT_CW)) element_bad = 1;
          if (slot.kind == SLOT_OP && inv_s1 !== slot.inv) element_bad = 1;
          if (row_s1 !== slot.row || col_s1 !== slot.col) element_bad = 1;
          if (addr_s1 !== pin_address(slot.row, slot.col)) element_bad = 1;
          if (pair_s1 !== (slot.kind == SLOT_OP && slot.pair)) element_bad = 1;
          if (slot.kind == SLOT_OP && slot.pair) begin
            partner_pairs++;
            if (pform_s1 !== slot.pform) element_bad = 1;
            if (paddr_s1 !== pin_address(slot.prow, slot.pcol)) element_bad = 1;
          end else if (slot.kind == SLOT_OP && slot.pair_op) begin
            lone_pairs++;
          end
          if (slot.kind == SLOT_OP && full_sweep) begin
            if (addr_s1 >= DEPTH || visited[addr_s1]) element_bad = 1;
            else visited[addr_s1] = 1;
            visits++;
          end
        end
        position++;
        if (position == expected.size()) begin
          if (agen_tag !== element_tag || busy) element_bad = 1;
        end else if (agen_tag === element_tag) begin
          element_bad = 1;
        end
        if (element_bad) begin
          fail($sformatf("memory %0d slot %0d of %0d", LABEL, position - 1, expected.size()));
          running = 0;
        end
      end else begin
        // Stream done or cut by an abort: nothing more may issue and the tag must be back
        if (valid_s1 || busy || agen_tag !== element_tag) begin
          fail($sformatf("memory %0d after the last slot (%0d of %0d)", LABEL, position,
                         expected.size()));
        end else if (full_sweep && !abort_seen && visits != DEPTH) begin
          fail($sformatf("memory %0d visited %0d of %0d addresses", LABEL, visits, DEPTH));
        end else begin
          passed++;
          if (element_held != 0) held_elements++;
        end
        running = 0;
      end
      if (abort) abort_seen = 1;
    end

    // Credit spend of the decision checked above, and the count it leaves
    if (rst_n && !credit_bad && read_p_q !== spend) begin
      fail($sformatf("memory %0d: credit spend %b at slot %0d, expected %b", LABEL, read_p_q,
                     position, spend));
      running = 0;
      credit_bad = 1;
    end
    if (spend) credit_spends++;
    credit = live_q ? credit + back_q - int'(spend) : free_q;

    if (start) begin
      build();
      plan();
      element_held = 0;
      position = 0;
      running = 1;
      element_bad = 0;
      abort_seen = abort;
      element_tag = tag;
      visits = 0;
      full_sweep = (amode == 0) && (nops == 0) && (hammer <= 1) && expected.size() != 0;
      foreach (visited[i]) visited[i] = 0;
    end

    // Hold for the next decision. The one taken at this edge stalls when the hold it sees is
    // up, or no credit is left, before a read and no abort cuts the element there.
    stall = running && (hold || (log_live && credit == 0)) && is_read(position) && !abort_seen;
    if (stall && hold && hold_left[position] > 0) hold_left[position]--;
    next = stall ? position : position + 1;
    hold_q <= hold;
    plan_hold <= running && next < expected.size() && hold_left[next] > 0;

    // Credits back for the next cycle, within the cap whatever the reads take
    room = CREDIT_CAP - credit - int'(credit_ret) - int'(credit_clean) - int'(credit_drop);
    credit_ret <= 1'b0;
    credit_clean <= 1'b0;
    credit_drop <= 1'b0;
    if (running && log_live) begin
      if (room > 0 && $urandom_range(1, 0) == 0) begin
        credit_ret <= 1'b1;
        room--;
      end
      if (room > 0 && $urandom_range(3, 0) == 0) begin
        credit_clean <= 1'b1;
        room--;
      end
      if (room > 0 && $urandom_range(3, 0) == 0) credit_drop <= 1'b1;
    end
    live_q <= log_live;
    free_q <= int'(credit_free);
    back_q <= int'(credit_ret) + int'(credit_clean) + int'(credit_drop);
    read_p_q <= read_p;
  end
endmodule

// Every memory of one build's table
module tb_agen_build #(
    parameter int BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic tag,
    input logic abort,
    input logic act,
    input logic [23:0] ops,
    input logic [2:0] nops,
    input logic [4:0] pair,
    input logic dir,
    input logic order,
    input logic [1:0] amode,
    input logic [15:0] hammer,
    input logic [15:0] iter,
    input logic [1:0] bound,
    input logic [1:0] hold_plan,
    input logic hold_start,
    input logic log_live,
    input logic [5:0] credit_free,
    output logic all_done
);
  generate
    if (BUILD == 0) begin : g_large
      `include "large/hb_cfg.vh"
      `include "tb_agen_lanes.svh"
    end else begin : g_small
      `include "small/hb_cfg.vh"
      `include "tb_agen_lanes.svh"
    end
  endgenerate
endmodule

module tb_agen;
  import tb_agen_pkg::*;

  localparam int WATCHDOG = 3_000_000;
  localparam logic [1:0] OPK_W = 2'd0;
  localparam logic [1:0] OPK_R = 2'd1;
  localparam logic [1:0] OPK_RWC = 2'd2;
  localparam logic [1:0] OPK_PAIR = 2'd3;

  logic clk = 0;
  logic rst_n = 0;
  logic start = 0;
  logic tag = 0;
  logic abort = 0;
  logic act = 1;
  logic [23:0] ops = 0;
  logic [2:0] nops = 0;
  logic [4:0] pair = 0;
  logic dir = 0;
  logic order = 0;
  logic [1:0] amode = 0;
  logic [15:0] hammer = 1;
  logic [15:0] iter = 0;
  logic [1:0] bound = 0;
  logic [1:0] hold_plan = HOLD_NONE;
  logic hold_start = 0;
  logic log_live = 0;
  logic [5:0] credit_free = 0;
  logic large_done;
  logic small_done;
  int cycles = 0;
  int elements = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("tb_agen: watchdog after %0d cycles", cycles);
      $display("tb_agen: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_agen: watchdog");
    end
  end

  tb_agen_build #(
      .BUILD(0)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .tag(tag),
      .abort(abort),
      .act(act),
      .ops(ops),
      .nops(nops),
      .pair(pair),
      .dir(dir),
      .order(order),
      .amode(amode),
      .hammer(hammer),
      .iter(iter),
      .bound(bound),
      .hold_plan(hold_plan),
      .hold_start(hold_start),
      .log_live(log_live),
      .credit_free(credit_free),
      .all_done(large_done)
  );

  tb_agen_build #(
      .BUILD(1)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .tag(tag),
      .abort(abort),
      .act(act),
      .ops(ops),
      .nops(nops),
      .pair(pair),
      .dir(dir),
      .order(order),
      .amode(amode),
      .hammer(hammer),
      .iter(iter),
      .bound(bound),
      .hold_plan(hold_plan),
      .hold_start(hold_start),
      .log_live(log_live),
      .credit_free(credit_free),
      .all_done(small_done)
  );

  function automatic logic [2:0] op(logic [1:0] kind, logic inv);
    return {kind, inv};
  endfunction

  // Pair fields {SPOL, PPOL, PCOL, PROW}
  function automatic logic [4:0] pair_fields(int prow, int pcol, int ppol, int spol);
    return {1'(spol), 1'(ppol), 1'(pcol), 2'(prow)};
  endfunction

  // One element: start for a cycle, hold the fields, wait for every memory's tag. A logged
  // session starts with e_free credits, and -1 runs the element outside one.
  task automatic run_element(input logic [23:0] e_ops, input int e_nops, input logic e_dir,
                             input logic e_order, input int e_amode, input int e_hammer,
                             input int e_iter, input int e_bound, input int abort_after = -1,
                             input int e_hold_plan = HOLD_NONE, input int hold_cycles = 0,
                             input logic [4:0] e_pair = 5'd0, input int e_free = -1);
    credit_free = (e_free >= 0) ? 6'(e_free) : 6'd0;
    @(negedge clk);
    tag = !tag;
    ops = e_ops;
    nops = e_nops[2:0];
    pair = e_pair;
    log_live = e_free >= 0;
    dir = e_dir;
    order = e_order;
    amode = e_amode[1:0];
    hammer = e_hammer[15:0];
    iter = e_iter[15:0];
    bound = e_bound[1:0];
    hold_plan = e_hold_plan[1:0];
    hold_start = hold_cycles > 0;
    start = 1;
    if (abort_after == 0) abort = 1;
    @(negedge clk);
    start = 0;
    for (int n = 1; !(large_done && small_done); n++) begin
      if (n == abort_after) abort = 1;
      if (n == hold_cycles) hold_start = 0;
      @(negedge clk);
    end
    hold_start = 0;
    repeat (3) @(negedge clk);
    abort = 0;
    log_live = 0;
    elements++;
  endtask

  // Targets at the first and last rows of the two-port memories (64, 75, 100 and 128 rows)
  localparam int T_PAIR[20] = '{0, 1, 2, 3, 61, 62, 63, 64, 72, 73, 74, 75, 97, 98, 99, 100, 125,
                                126, 127, 128};

  localparam int T_VALUES[20] = '{0, 1, 2, 3, 4, 15, 31, 47, 63, 64, 74, 99, 124, 127, 128, 255,
                                  319, 383, 511, 512};

  initial begin
    logic [23:0] mixed;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    mixed = {12'd0, op(OPK_R, 0), op(OPK_RWC, 1), op(OPK_RWC, 0), op(OPK_W, 1)};
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // Full sweeps, one read per address
    for (int o = 0; o < 2; o++)
    for (int d = 0; d < 2; d++)
    run_element({21'd0, op(OPK_R, 0)}, 0, d[0], o[0], 0, 1, 0, 0);

    // Full sweep with a mixed list
    run_element(mixed, 3, 0, 0, 0, 1, 0, 0);
    run_element(mixed, 3, 1, 1, 0, 1, 0, 0);

    // One wordline and its neighbors at many targets, both directions and orders
    for (int a = 1; a <= 2; a++)
    for (int i = 0; i < 20; i++)
    for (int o = 0; o < 2; o++)
    for (int d = 0; d < 2; d++)
    run_element(mixed, 3, d[0], o[0], a, 1 + (i % 3), T_VALUES[i], 0);

    // Per-memory bounds
    for (int i = 0; i < 20; i++) run_element({21'd0, op(OPK_W, 1)}, 0, 0, 0, 1, 1, T_VALUES[i], 1);
    for (int i = 0; i < 10; i++) run_element({21'd0, op(OPK_RWC, 0)}, 0, 1, 0, 1, 1, i, 2);
    run_element({21'd0, op(OPK_R, 1)}, 0, 1, 1, 0, 1, 5, 2);

    // Lane outside the session
    act = 0;
    run_element(mixed, 3, 0, 0, 0, 2, 0, 0);
    run_element(mixed, 3, 1, 0, 1, 1, 3, 0);
    act = 1;

    // Aborts at the start and at several offsets
    run_element(mixed, 3, 0, 0, 0, 1, 0, 0, 0);
    for (int offset = 1; offset < 12; offset++) run_element(mixed, 3, offset[0], 0, 0, 2, 0, 0, offset);
    run_element({21'd0, op(OPK_R, 0)}, 0, 1, 1, 0, 1, 0, 0, 300);

    // Random short elements
    for (int n = 0; n < 200; n++) begin
      logic [23:0] random_ops;
      int random_nops;
      random_nops = $urandom_range(7, 0);
      for (int k = 0; k < 8; k++) random_ops[3*k+:3] = {2'($urandom_range(2, 0)), 1'($urandom())};
      run_element(random_ops, random_nops, 1'($urandom()), 1'($urandom()),
                  $urandom_range(2, 1), $urandom_range(3, 1), $urandom_range(520, 0),
                  $urandom_range(2, 0));
    end

    // A few random full sweeps with short lists
    for (int n = 0; n < 4; n++) begin
      logic [23:0] random_ops;
      for (int k = 0; k < 8; k++) random_ops[3*k+:3] = {2'($urandom_range(2, 0)), 1'($urandom())};
      run_element(random_ops, $urandom_range(1, 0), 1'($urandom()), 1'($urandom()), 0, 1, 0, 0);
    end

    // Analysis holds before the first read, mid element, at the last read, back to back, at
    // hammer turns, on every read and at random slots, with the stream of the same element
    // unheld as the expectation
    begin
      logic [23:0] reads_first;
      logic [23:0] read_pair;
      reads_first = {12'd0, op(OPK_R, 1), op(OPK_RWC, 0), op(OPK_W, 1), op(OPK_R, 0)};
      read_pair = {15'd0, op(OPK_R, 1), op(OPK_R, 0), op(OPK_W, 0)};
      for (int p = HOLD_POINTS; p <= HOLD_RANDOM; p++)
      for (int d = 0; d < 2; d++) begin
        run_element(mixed, 3, d[0], 0, 1, 1, 5, 0, -1, p);
        run_element(reads_first, 3, d[0], d[0], 2, 3, 40, 0, -1, p, 3);
        run_element(read_pair, 2, d[0], 0, 1, 2, 63, 0, -1, p, 1);
        run_element({21'd0, op(OPK_RWC, 1)}, 0, d[0], !d[0], 2, 4, 99, 0, -1, p, 2);
        run_element({21'd0, op(OPK_W, 0)}, 0, d[0], 0, 1, 2, 3, 0, -1, p, 4);
      end
      run_element({21'd0, op(OPK_R, 0)}, 0, 0, 0, 0, 1, 0, 0, -1, HOLD_EVERY_READ, 2);
      run_element(mixed, 3, 1, 0, 0, 1, 0, 0, -1, HOLD_RANDOM);
      for (int offset = 1; offset < 8; offset++)
      run_element(read_pair, 2, offset[0], 0, 1, 2, 7, 0, offset, HOLD_EVERY_READ, offset % 3);
    end

    // Pairs over every address: each partner offset in both directions and orders, the
    // element lists of the two-port March and single pairs of either form
    begin
      logic [23:0] write_pairs;
      logic [23:0] read_pairs;
      write_pairs = {15'd0, op(OPK_PAIR, 1), op(OPK_PAIR, 0), op(OPK_W, 0)};
      read_pairs = {12'd0, op(OPK_W, 1), op(OPK_PAIR, 0), op(OPK_PAIR, 1), op(OPK_R, 0)};
      for (int prow = 0; prow < 3; prow++)
      for (int pcol = 0; pcol < 2; pcol++)
      for (int d = 0; d < 2; d++)
      for (int o = 0; o < 2; o++) begin
        if ((prow + pcol + o) % 2 == 0)
          run_element(write_pairs, 2, d[0], o[0], 0, 1, 0, 0, -1, HOLD_NONE, 0,
                      pair_fields(prow, pcol, d, o));
        else
          run_element(read_pairs, 3, d[0], o[0], 0, 1, 0, 0, -1, HOLD_NONE, 0,
                      pair_fields(prow, pcol, o, d));
      end
      for (int form = 0; form < 2; form++)
      for (int d = 0; d < 2; d++)
      run_element({21'd0, op(OPK_PAIR, form[0])}, 0, d[0], form[0], 0, 1, 0, 0, -1, HOLD_NONE, 0,
                  pair_fields(1 + d, 1, form, 1 - form));
      run_element({21'd0, op(OPK_PAIR, 1)}, 0, 1, 0, 0, 2, 0, 0, -1, HOLD_NONE, 0,
                  pair_fields(2, 1, 1, 0));

      // One wordline and its neighbors, with targets on the first and last rows of every
      // two-port memory, hammered, and some in logged sessions
      for (int a = 1; a <= 2; a++)
      for (int i = 0; i < 20; i++)
      for (int f = 0; f < 3; f++)
      for (int d = 0; d < 2; d++)
      run_element(f == 1 ? read_pairs : write_pairs, f == 1 ? 3 : 2, d[0], f[0], a, 1 + (i % 3),
                  T_PAIR[i], 0, -1, HOLD_NONE, 0, pair_fields(f, 1 - (f % 2), d, f),
                  (i % 4 == 3) ? f : -1);
    end

    // Logged sessions: every read that happens spends a credit and waits for one, and a pair
    // that loses its read neither spends nor waits
    for (int n = 0; n < 4; n++)
    run_element(n[0] ? {21'd0, op(OPK_PAIR, 1)} : {18'd0, op(OPK_PAIR, 0), op(OPK_PAIR, 1)}, n / 2,
                n[0], n[1], 0, 1, 0, 0, -1, HOLD_NONE, 0, pair_fields(1 + n[0], n[1], 0, 1), n);
    run_element(mixed, 3, 1, 0, 0, 1, 0, 0, -1, HOLD_NONE, 0, 5'd0, 2);
    for (int i = 0; i < 20; i++)
    run_element({15'd0, op(OPK_PAIR, 1), op(OPK_RWC, 0), op(OPK_PAIR, 0)}, 2, i[0], 0, 1 + i[1],
                1 + i[2], T_PAIR[i], 0, -1, (i % 3 == 0) ? HOLD_RANDOM : HOLD_NONE, 0,
                pair_fields(1 + i[0], i[1], i[2], i[3]), i % 4);

    // Analysis holds and aborts around pairs
    for (int p = HOLD_POINTS; p <= HOLD_RANDOM; p++)
    for (int d = 0; d < 2; d++) begin
      run_element({15'd0, op(OPK_PAIR, 0), op(OPK_PAIR, 1), op(OPK_W, 0)}, 2, d[0], 0, 1, 2, 99,
                  0, -1, p, 1, pair_fields(1, 1, d, 0));
      run_element({18'd0, op(OPK_PAIR, 1), op(OPK_R, 1)}, 1, d[0], d[0], 2, 3, 126, 0, -1, p, 2,
                  pair_fields(2, 0, 0, d));
    end
    for (int offset = 1; offset < 10; offset++)
    run_element({15'd0, op(OPK_PAIR, 0), op(OPK_PAIR, 1), op(OPK_R, 0)}, 2, offset[0], 0, 2, 2,
                74, 0, offset, HOLD_EVERY_READ, offset % 3, pair_fields(offset % 3, 1, 1, 0),
                (offset % 2 == 0) ? 1 : -1);

    // Random short elements with pairs, partner offsets and credits
    for (int n = 0; n < 200; n++) begin
      logic [23:0] random_ops;
      for (int k = 0; k < 8; k++) random_ops[3*k+:3] = {2'($urandom_range(3, 0)), 1'($urandom())};
      run_element(random_ops, $urandom_range(7, 0), 1'($urandom()), 1'($urandom()),
                  $urandom_range(2, 1), $urandom_range(3, 1), $urandom_range(140, 0),
                  $urandom_range(2, 0), -1, $urandom_range(3, 0), 0,
                  pair_fields($urandom_range(2, 0), $urandom_range(1, 0), $urandom_range(1, 0),
                              $urandom_range(1, 0)), int'($urandom_range(4, 0)) - 1);
    end

    repeat (5) @(negedge clk);
    $display("tb_agen: %0d elements, %0d cycles", elements, cycles);
    $display("tb_agen: %0d issue-stage copies checked, %0d with a partner", issue_copies,
             partner_copies);
    $display("tb_agen: %0d held cycles in %0d elements, %0d of them without a credit",
             held_cycles, held_elements, credit_held_cycles);
    $display("tb_agen: %0d pairs with the secondary access, %0d without, %0d credits spent",
             partner_pairs, lone_pairs, credit_spends);
    $display("tb_agen: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0 || issue_copies == 0 || held_elements == 0 ||
        credit_held_cycles == 0 || partner_pairs == 0 || lone_pairs == 0 || partner_copies == 0 ||
        credit_spends == 0)
      $fatal(1, "tb_agen failed");
    $finish;
  end
endmodule

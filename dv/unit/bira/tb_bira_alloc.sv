// Unit test of hb_bira_alloc against a brute-force search over every assignment of free spares,
// with the spare-test records of each spare

module tb_bira_alloc;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int SR = HB_SPARE_ROWS;
  localparam int SC = HB_SPARE_COLS;
  localparam int S = SR + SC;
  localparam int E = 2 * SR * SC;
  localparam int EV = (E > 0) ? E : 1;
  localparam int TW = HB_TARGET_W;
  localparam int ROUNDS = ((SR > 1) ? 2 : 1) * ((SC > 1) ? 2 : 1);
  localparam int TIMEOUT = 4000;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sched_alloc_start_p;
  logic [NM-1:0] sched_alloc_mask;
  logic [NM-1:0] lane_bira_fail;
  logic [NM-1:0] lane_bira_unrep;
  logic [NM*S-1:0] lane_bira_new_valid;
  logic [NM*S*TW-1:0] lane_bira_new_target;
  logic [NM*EV-1:0] lane_bira_store_valid;
  logic [NM*EV*TW-1:0] lane_bira_store_row;
  logic [NM*EV*7-1:0] lane_bira_store_bit;
  logic [NM*S-1:0] lane_spare_tested;
  logic [NM*2*S-1:0] lane_spare_count;
  logic [NM*S-1:0] lane_spare_more;
  logic [NM*2*S*TW-1:0] lane_spare_pos;
  logic [NM*S-1:0] fuse_tab_valid;
  logic [NM*S*TW-1:0] fuse_tab_target;
  logic alloc_wr_p;
  logic [4:0] alloc_wr_mem;
  logic [1:0] alloc_wr_spare;
  logic [TW-1:0] alloc_wr_target;
  logic alloc_busy;
  logic alloc_done_p;
  logic [NM-1:0] alloc_new;
  logic [NM-1:0] alloc_unrep;

  hb_bira_alloc dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_alloc_start_p(sched_alloc_start_p),
      .sched_alloc_mask(sched_alloc_mask),
      .lane_bira_fail(lane_bira_fail),
      .lane_bira_unrep(lane_bira_unrep),
      .lane_bira_new_valid(lane_bira_new_valid),
      .lane_bira_new_target(lane_bira_new_target),
      .lane_bira_store_valid(lane_bira_store_valid),
      .lane_bira_store_row(lane_bira_store_row),
      .lane_bira_store_bit(lane_bira_store_bit),
      .lane_spare_tested(lane_spare_tested),
      .lane_spare_count(lane_spare_count),
      .lane_spare_more(lane_spare_more),
      .lane_spare_pos(lane_spare_pos),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .alloc_busy(alloc_busy),
      .alloc_done_p(alloc_done_p),
      .alloc_new(alloc_new),
      .alloc_unrep(alloc_unrep)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Lane state and old table entries of every memory
  bit mem_fail[NM];
  bit mem_unrep[NM];
  bit online_valid[NM][S];
  int online_target[NM][S];
  bit cell_valid[NM][EV];
  int cell_row[NM][EV];
  int cell_bit[NM][EV];
  bit old_valid[NM][S];
  int old_target[NM][S];

  // Spare-test records: positions are bits for a spare row and rows for a spare column
  bit rec_tested[NM][S];
  int rec_count[NM][S];
  bit rec_more[NM][S];
  int rec_pos[NM][S][2];

  function automatic void clear_memory(input int mem);
    mem_fail[mem]  = 1'b0;
    mem_unrep[mem] = 1'b0;
    for (int spare = 0; spare < S; spare++) begin
      online_valid[mem][spare] = 1'b0;
      online_target[mem][spare] = 0;
      old_valid[mem][spare] = 1'b0;
      old_target[mem][spare] = 0;
      rec_tested[mem][spare] = 1'b0;
      rec_count[mem][spare] = 0;
      rec_more[mem][spare] = 1'b0;
      rec_pos[mem][spare][0] = 0;
      rec_pos[mem][spare][1] = 0;
    end
    for (int entry = 0; entry < EV; entry++) begin
      cell_valid[mem][entry] = 1'b0;
      cell_row[mem][entry]   = 0;
      cell_bit[mem][entry]   = 0;
    end
  endfunction

  function automatic void add_cell(input int mem, input int row, input int bit_index);
    for (int entry = 0; entry < E; entry++) begin
      if (!cell_valid[mem][entry]) begin
        cell_valid[mem][entry] = 1'b1;
        cell_row[mem][entry] = row;
        cell_bit[mem][entry] = bit_index;
        mem_fail[mem] = 1'b1;
        return;
      end
    end
    $fatal(1, "add_cell: store of memory %0d is full", mem);
  endfunction

  function automatic bit is_row(input int spare);
    return spare < SR;
  endfunction

  // A record is read only where the spare test wrote it
  function automatic int rec_places(input int mem, input int spare);
    if (!rec_tested[mem][spare]) return 0;
    return (rec_count[mem][spare] > 2) ? 2 : rec_count[mem][spare];
  endfunction

  function automatic bit rec_full(input int mem, input int spare);
    return rec_tested[mem][spare] && rec_more[mem][spare];
  endfunction

  function automatic void set_record(input int mem, input int spare, input int count,
                                     input int first, input int second, input bit more);
    rec_tested[mem][spare] = 1'b1;
    rec_count[mem][spare] = count;
    rec_pos[mem][spare][0] = first;
    rec_pos[mem][spare][1] = second;
    rec_more[mem][spare] = more;
  endfunction

  // Every free spare without a record of its own was tested and found clean
  function automatic void test_free_spares(input int mem);
    for (int spare = 0; spare < S; spare++) begin
      if (!old_valid[mem][spare] && !rec_tested[mem][spare]) set_record(mem, spare, 0, 0, 0, 1'b0);
    end
  endfunction

  // An online spare on an entry that is already valid is not taken
  function automatic bit online(input int mem, input int spare);
    return online_valid[mem][spare] && !old_valid[mem][spare];
  endfunction

  // Drive the buses from the arrays, whole buses at a time
  logic table_clear = 1'b0;
  logic [NM*S-1:0] base_valid = '0;
  logic [NM*S*TW-1:0] base_target = '0;

  task automatic drive_lanes();
    logic [NM-1:0] fail_bus = '0;
    logic [NM-1:0] unrep_bus = '0;
    logic [NM*S-1:0] new_valid_bus = '0;
    logic [NM*S*TW-1:0] new_target_bus = '0;
    logic [NM*EV-1:0] store_valid_bus = '0;
    logic [NM*EV*TW-1:0] store_row_bus = '0;
    logic [NM*EV*7-1:0] store_bit_bus = '0;
    logic [NM*S-1:0] old_valid_bus = '0;
    logic [NM*S*TW-1:0] old_target_bus = '0;
    logic [NM*S-1:0] tested_bus = '0;
    logic [NM*2*S-1:0] count_bus = '0;
    logic [NM*S-1:0] more_bus = '0;
    logic [NM*2*S*TW-1:0] pos_bus = '0;
    for (int mem = 0; mem < NM; mem++) begin
      fail_bus[mem]  = mem_fail[mem];
      unrep_bus[mem] = mem_unrep[mem];
      for (int spare = 0; spare < S; spare++) begin
        new_valid_bus[S*mem+spare] = online_valid[mem][spare];
        new_target_bus[TW*(S*mem+spare)+:TW] = TW'(online_target[mem][spare]);
        old_valid_bus[S*mem+spare] = old_valid[mem][spare];
        old_target_bus[TW*(S*mem+spare)+:TW] = TW'(old_target[mem][spare]);
        tested_bus[S*mem+spare] = rec_tested[mem][spare];
        count_bus[2*(S*mem+spare)+:2] = 2'(rec_count[mem][spare]);
        more_bus[S*mem+spare] = rec_more[mem][spare];
        for (int place = 0; place < 2; place++) begin
          pos_bus[TW*(2*(S*mem+spare)+place)+:TW] = TW'(rec_pos[mem][spare][place]);
        end
      end
      for (int entry = 0; entry < EV; entry++) begin
        store_valid_bus[EV*mem+entry] = (E > 0) && cell_valid[mem][entry];
        store_row_bus[TW*(EV*mem+entry)+:TW] = TW'(cell_row[mem][entry]);
        store_bit_bus[7*(EV*mem+entry)+:7] = 7'(cell_bit[mem][entry]);
      end
    end
    lane_bira_fail <= fail_bus;
    lane_bira_unrep <= unrep_bus;
    lane_bira_new_valid <= new_valid_bus;
    lane_bira_new_target <= new_target_bus;
    lane_bira_store_valid <= store_valid_bus;
    lane_bira_store_row <= store_row_bus;
    lane_bira_store_bit <= store_bit_bus;
    base_valid <= old_valid_bus;
    base_target <= old_target_bus;
    table_clear <= 1'b1;
    lane_spare_tested <= tested_bus;
    lane_spare_count <= count_bus;
    lane_spare_more <= more_bus;
    lane_spare_pos <= pos_bus;
  endtask

  // Table model: the old entries, and the entries written since the lanes were last driven.
  // The table is stable from there to the end of the pass, as the checker expects.
  logic [NM*S-1:0] written_valid = '0;
  logic [NM*S*TW-1:0] written_target = '0;

  always_comb begin
    fuse_tab_valid = base_valid | written_valid;
    for (int entry = 0; entry < NM * S; entry++) begin
      fuse_tab_target[TW*entry+:TW] = written_valid[entry] ? written_target[TW*entry+:TW] :
          base_target[TW*entry+:TW];
    end
  end

  // Write log
  int write_mem[$];
  int write_spare[$];
  int write_target[$];
  int write_bad = 0;
  int cycle = 0;
  int done_count = 0;
  int done_cycle = 0;
  int start_cycle = 0;
  int busy_bad = 0;
  bit in_pass = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (table_clear) written_valid <= '0;
    if (rst_n && alloc_wr_p) begin
      int entry;
      entry = S * int'(alloc_wr_mem) + int'(alloc_wr_spare);
      write_mem.push_back(int'(alloc_wr_mem));
      write_spare.push_back(int'(alloc_wr_spare));
      write_target.push_back(int'(alloc_wr_target));
      if (int'(alloc_wr_mem) >= NM || int'(alloc_wr_spare) >= S || !in_pass) begin
        write_bad <= write_bad + 1;
      end else begin
        written_valid[entry] <= 1'b1;
        written_target[TW*entry+:TW] <= alloc_wr_target;
      end
    end
    if (rst_n && sched_alloc_start_p) start_cycle <= cycle;
    if (rst_n && alloc_done_p) begin
      done_count <= done_count + 1;
      done_cycle <= cycle;
    end
    if (rst_n && in_pass && done_count == 0 && !alloc_busy && !sched_alloc_start_p)
      busy_bad <= busy_bad + 1;
  end

  // Coverage by the rules of the specification, for old entries plus a set of new ones
  function automatic bit column_covers(input int mem, input int spare, input int bit_index,
                                       input bit new_valid[S], input int new_target[S]);
    if (is_row(spare) || !new_valid[spare] || new_target[spare] != bit_index) return 1'b0;
    for (int other = SR; other < S; other++) begin
      if (old_valid[mem][other] && old_target[mem][other] == bit_index && other >= spare)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit row_covers(input int mem, input int spare, input int row,
                                    input bit new_valid[S], input int new_target[S]);
    if (!is_row(spare) || !new_valid[spare] || new_target[spare] != row) return 1'b0;
    for (int other = 0; other < SR; other++) begin
      if (old_valid[mem][other] && old_target[mem][other] == row && other >= spare) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit covers_all(input int mem, input bit new_valid[S], input int new_target[S]);
    for (int entry = 0; entry < E; entry++) begin
      bit covered = 1'b0;
      bit column_on_bit = 1'b0;
      if (!cell_valid[mem][entry]) continue;
      for (int spare = SR; spare < S; spare++) begin
        if ((old_valid[mem][spare] && old_target[mem][spare] == cell_bit[mem][entry]) ||
            (new_valid[spare] && new_target[spare] == cell_bit[mem][entry]))
          column_on_bit = 1'b1;
        if (column_covers(mem, spare, cell_bit[mem][entry], new_valid, new_target)) covered = 1'b1;
      end
      for (int spare = 0; spare < SR; spare++) begin
        if (!column_on_bit && row_covers(mem, spare, cell_row[mem][entry], new_valid, new_target))
          covered = 1'b1;
      end
      if (!covered) return 1'b0;
    end
    return records_hidden(mem, new_valid, new_target);
  endfunction

  // A row free at the spare test (TESTED), valid from an earlier pass or new, on the row and
  // above every row that was valid at the test there
  function automatic bit tested_row_wins(input int mem, input int row, input bit new_valid[S],
                                         input int new_target[S]);
    for (int spare = 0; spare < SR; spare++) begin
      bit above = 1'b1;
      if (!rec_tested[mem][spare]) continue;
      if (!((old_valid[mem][spare] && old_target[mem][spare] == row) ||
            (new_valid[spare] && new_target[spare] == row)))
        continue;
      for (int other = spare + 1; other < SR; other++) begin
        if (old_valid[mem][other] && !rec_tested[mem][other] && old_target[mem][other] == row)
          above = 1'b0;
      end
      if (above) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cover rule of the spare test: no given spare has MORE, a recorded bit of a given row has
  // a column (valid or new) on it, and a recorded row of a given column has a tested row on
  // it that wins over the rows valid at the test there
  function automatic bit records_hidden(input int mem, input bit new_valid[S],
                                        input int new_target[S]);
    for (int spare = 0; spare < S; spare++) begin
      if (!new_valid[spare]) continue;
      if (rec_full(mem, spare)) return 1'b0;
      for (int place = 0; place < rec_places(mem, spare); place++) begin
        int position = rec_pos[mem][spare][place];
        bit hidden = 1'b0;
        if (is_row(spare)) begin
          for (int column = SR; column < S; column++) begin
            if ((old_valid[mem][column] && old_target[mem][column] == position) ||
                (new_valid[column] && new_target[column] == position))
              hidden = 1'b1;
          end
        end else begin
          hidden = tested_row_wins(mem, position, new_valid, new_target);
        end
        if (!hidden) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Brute force: every free spare unused or aimed at a row or bit of a stored cell, or at a
  // position that a spare of the other kind recorded. Any other target covers nothing.
  int choices[S][$];

  function automatic void add_choice(input int spare, input int value);
    foreach (choices[spare][index]) begin
      if (choices[spare][index] == value) return;
    end
    choices[spare].push_back(value);
  endfunction

  function automatic bit cover_exists(input int mem);
    bit new_valid[S];
    int new_target[S];
    int pick[S];
    int total = 1;
    for (int spare = 0; spare < S; spare++) begin
      choices[spare].delete();
      choices[spare].push_back(-1);
      if (old_valid[mem][spare] || online(mem, spare) || rec_full(mem, spare)) continue;
      for (int entry = 0; entry < E; entry++) begin
        if (!cell_valid[mem][entry]) continue;
        add_choice(spare, is_row(spare) ? cell_row[mem][entry] : cell_bit[mem][entry]);
      end
      for (int other = 0; other < S; other++) begin
        if (is_row(other) == is_row(spare)) continue;
        for (int place = 0; place < rec_places(mem, other); place++) begin
          add_choice(spare, rec_pos[mem][other][place]);
        end
      end
      total *= choices[spare].size();
    end
    for (int code = 0; code < total; code++) begin
      int rest = code;
      for (int spare = 0; spare < S; spare++) begin
        pick[spare] = choices[spare][rest%choices[spare].size()];
        rest /= choices[spare].size();
        new_valid[spare]  = online(mem, spare) || pick[spare] >= 0;
        new_target[spare] = online(mem, spare) ? online_target[mem][spare] : pick[spare];
      end
      if (covers_all(mem, new_valid, new_target)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every online spare written with the lane's target
  function automatic bit online_written(input int mem, input bit new_valid[S],
                                        input int new_target[S]);
    for (int spare = 0; spare < S; spare++) begin
      if (!online(mem, spare)) continue;
      if (!new_valid[spare] || new_target[spare] != online_target[mem][spare]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Two spares of one kind from the search on the same target
  function automatic bit search_twice(input int mem, input bit new_valid[S],
                                      input int new_target[S]);
    for (int spare = 0; spare < S; spare++) begin
      for (int other = spare + 1; other < S; other++) begin
        if (is_row(spare) != is_row(other) || !new_valid[spare] || !new_valid[other]) continue;
        if (online(mem, spare) || online(mem, other)) continue;
        if (new_target[spare] == new_target[other]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One pass: start, wait for done, check every memory against the brute force
  int pass_count = 0;
  int repairable_count = 0;
  int unrep_count = 0;
  int max_cycles = 0;

  task automatic run_pass(input logic [NM-1:0] mask, input string name, output int cycles);
    bit timed_out = 1'b0;
    bit bad_memory = 1'b0;
    drive_lanes();
    write_mem.delete();
    write_spare.delete();
    write_target.delete();
    @(posedge clk);
    table_clear <= 1'b0;
    @(posedge clk);
    done_count = 0;
    sched_alloc_mask <= mask;
    sched_alloc_start_p <= 1'b1;
    in_pass <= 1'b1;
    @(posedge clk);
    sched_alloc_start_p <= 1'b0;
    sched_alloc_mask <= $urandom();
    fork
      begin
        wait (done_count != 0);
      end
      begin
        repeat (TIMEOUT) @(posedge clk);
        timed_out = 1'b1;
      end
    join_any
    disable fork;
    @(posedge clk);
    in_pass <= 1'b0;
    cycles = done_cycle - start_cycle;
    check(!timed_out && done_count == 1, {name, ": one done pulse"});
    check(!alloc_busy, {name, ": busy falls after done"});

    for (int mem = 0; mem < NM; mem++) begin
      bit expect_active = mask[mem] && mem_fail[mem];
      bit expect_unrep;
      bit new_valid[S];
      int new_target[S];
      bit duplicate = 1'b0;
      bit on_old = 1'b0;
      bit online_missing = 1'b0;
      int writes = 0;
      for (int spare = 0; spare < S; spare++) begin
        new_valid[spare]  = 1'b0;
        new_target[spare] = 0;
      end
      foreach (write_mem[index]) begin
        if (write_mem[index] != mem) continue;
        writes++;
        if (new_valid[write_spare[index]]) duplicate = 1'b1;
        if (old_valid[mem][write_spare[index]]) on_old = 1'b1;
        new_valid[write_spare[index]]  = 1'b1;
        new_target[write_spare[index]] = write_target[index];
      end
      if (!expect_active) begin
        if (writes != 0 || alloc_new[mem] || alloc_unrep[mem]) begin
          bad_memory = 1'b1;
          $display("  %s: memory %0d is not in the pass but got writes %0d, new %0b, unrep %0b",
                   name, mem, writes, alloc_new[mem], alloc_unrep[mem]);
        end
        continue;
      end
      expect_unrep = mem_unrep[mem] || !cover_exists(mem);
      if (expect_unrep) begin
        unrep_count++;
        if (!alloc_unrep[mem] || alloc_new[mem] || writes != 0) begin
          bad_memory = 1'b1;
          $display("  %s: memory %0d has no cover but got unrep %0b, new %0b, writes %0d", name,
                   mem, alloc_unrep[mem], alloc_new[mem], writes);
        end
        continue;
      end
      repairable_count++;
      online_missing = !online_written(mem, new_valid, new_target);
      if (search_twice(mem, new_valid, new_target)) duplicate = 1'b1;
      if (alloc_unrep[mem] || alloc_new[mem] != (writes != 0) || duplicate || on_old ||
          online_missing || !covers_all(
              mem, new_valid, new_target
          )) begin
        bad_memory = 1'b1;
        $display("  %s: memory %0d repairable, got unrep %0b new %0b writes %0d, %0b %0b %0b %s",
                 name, mem, alloc_unrep[mem], alloc_new[mem], writes, duplicate, on_old,
                 online_missing, "(twice, on an old entry, online spare missing)");
        show_memory(mem);
      end
    end
    check(!bad_memory, {name, ": every memory's outcome agrees with the brute force"});
    pass_count++;
    if (cycles > max_cycles) max_cycles = cycles;
  endtask

  function automatic void show_memory(input int mem);
    $display("    fail %0b unrep %0b", mem_fail[mem], mem_unrep[mem]);
    for (int spare = 0; spare < S; spare++) begin
      string kind = is_row(spare) ? "row" : "col";
      $display("    spare %0d (%s): old %0b %0d, online %0b %0d, record %0b %0d (%0d %0d) more %0b",
               spare, kind, old_valid[mem][spare], old_target[mem][spare],
               online_valid[mem][spare], online_target[mem][spare], rec_tested[mem][spare],
               rec_count[mem][spare], rec_pos[mem][spare][0], rec_pos[mem][spare][1],
               rec_more[mem][spare]);
    end
    for (int entry = 0; entry < E; entry++) begin
      int row = cell_row[mem][entry];
      int bit_index = cell_bit[mem][entry];
      if (cell_valid[mem][entry]) $display("    cell %0d: row %0d bit %0d", entry, row, bit_index);
    end
    foreach (write_mem[index]) begin
      if (write_mem[index] == mem)
        $display("    write spare %0d target %0d", write_spare[index], write_target[index]);
    end
  endfunction

  // Writes of one memory in the order they came, as " spare:target" pairs
  function automatic string writes_of(input int mem);
    string text = "";
    foreach (write_mem[index]) begin
      if (write_mem[index] == mem)
        text = {text, $sformatf(" %0d:%0d", write_spare[index], write_target[index])};
    end
    return text;
  endfunction

  // Random memories: rows and bits from small pools, so cells share targets with each other
  // and with old and online spares, and records land on them too
  function automatic void random_memory(input int mem, input int fail_percent,
                                        input bit records = 1'b0);
    int rows  [3];
    int bits  [3];
    int cells;
    clear_memory(mem);
    for (int index = 0; index < 3; index++) begin
      rows[index] = ($urandom_range(3, 0) == 0) ? $urandom_range((1 << TW) - 1, 0) :
          $urandom_range(15, 0);
      bits[index] = ($urandom_range(3, 0) == 0) ? $urandom_range(71, 0) : $urandom_range(7, 0);
    end
    for (int spare = 0; spare < S; spare++) begin
      if ($urandom_range(99, 0) < 30) begin
        old_valid[mem][spare] = 1'b1;
        old_target[mem][spare] = is_row(spare) ? rows[$urandom_range(2, 0)] :
            bits[$urandom_range(2, 0)];
      end
    end
    if ($urandom_range(99, 0) >= fail_percent) return;
    mem_fail[mem]  = 1'b1;
    mem_unrep[mem] = ($urandom_range(99, 0) < 8);
    for (int spare = 0; spare < S; spare++) begin
      if (!old_valid[mem][spare] && $urandom_range(99, 0) < 20) begin
        online_valid[mem][spare] = 1'b1;
        online_target[mem][spare] = is_row(spare) ? rows[$urandom_range(2, 0)] :
            bits[$urandom_range(2, 0)];
      end
    end
    cells = (E > 0) ? $urandom_range(E, 0) : 0;
    for (int attempt = 0; attempt < 4 * E && cells > 0; attempt++) begin
      int row = rows[$urandom_range(2, 0)];
      int bit_index = bits[$urandom_range(2, 0)];
      bit seen = 1'b0;
      for (int entry = 0; entry < E; entry++) begin
        if (cell_valid[mem][entry] && cell_row[mem][entry] == row &&
            cell_bit[mem][entry] == bit_index)
          seen = 1'b1;
      end
      if (seen) continue;
      add_cell(mem, row, bit_index);
      cells--;
    end
    if (records) random_records(mem, rows, bits);
  endfunction

  // Every spare that was free at the spare test (online ones included) is tested, and so is
  // about a third of the valid ones, as given in an earlier pass of the session. A spare row
  // records up to SC bits and a spare column up to SR rows. The untested valid spares carry
  // stray fields now and then, which must be ignored. A free spare is never left untested,
  // because the spare test gives every free spare of its memory a target.
  function automatic void random_records(input int mem, input int rows[3], input int bits[3]);
    for (int spare = 0; spare < S; spare++) begin
      int capacity = is_row(spare) ? SC : SR;
      bit earlier = old_valid[mem][spare] && ($urandom_range(99, 0) < 35);
      if (old_valid[mem][spare] && !earlier) begin
        if ($urandom_range(99, 0) < 30) begin
          rec_count[mem][spare] = $urandom_range(2, 1);
          rec_more[mem][spare]  = $urandom_range(1, 0);
          rec_pos[mem][spare][0] = $urandom_range(15, 0);
        end
        continue;
      end
      rec_tested[mem][spare] = 1'b1;
      if ($urandom_range(99, 0) < 8) begin
        rec_more[mem][spare]  = 1'b1;
        rec_count[mem][spare] = capacity;
      end else if (capacity > 0 && $urandom_range(99, 0) < 40) begin
        rec_count[mem][spare] = $urandom_range(capacity, 1);
      end
      for (int place = 0; place < rec_count[mem][spare]; place++) begin
        int value;
        do begin
          if ($urandom_range(4, 0) == 0) value = is_row(spare) ? $urandom_range(71, 0) :
              $urandom_range((1 << TW) - 1, 0);
          else value = is_row(spare) ? bits[$urandom_range(2, 0)] : rows[$urandom_range(2, 0)];
        end while (place == 1 && value == rec_pos[mem][spare][0]);
        rec_pos[mem][spare][place] = value;
      end
    end
  endfunction

  // Directed maps with spare-test records (large build, spare columns are SR and SR + 1).
  // Each expected cover was worked out by hand from the cover rule, and run_pass checks it
  // against the brute force as well.
  task automatic ar3_cases();
    int cycles;
    int column0 = SR;
    int column1 = SR + 1;
    string expect_writes[NM];
    bit expect_unrep[NM];
    clear_all();
    for (int mem = 0; mem < NM; mem++) begin
      expect_writes[mem] = "";
      expect_unrep[mem]  = 1'b0;
    end

    // Dead row 5 reaching into both spare columns, with bit 3 failing in rows 10 and 20. Row 5
    // takes a row either way, because columns on bits 0 and 7 would bring (5, 0) and (5, 7) back,
    // and the column on bit 3 then has its recorded row 5 hidden by that row.
    add_cell(0, 5, 0);
    add_cell(0, 5, 7);
    add_cell(0, 10, 3);
    add_cell(0, 20, 3);
    set_record(0, 0, 0, 0, 0, 1'b0);
    set_record(0, 1, 0, 0, 0, 1'b0);
    set_record(0, column0, 1, 5, 0, 1'b0);
    set_record(0, column1, 1, 5, 0, 1'b0);
    expect_writes[0] = $sformatf(" 0:5 %0d:3", column0);

    // The same dead row taken online with a must-repair column on bit 3. The online column's
    // recorded row 5 is hidden by the online row, so the lane's two spares are the cover.
    mem_fail[1] = 1'b1;
    online_valid[1][0] = 1'b1;
    online_target[1][0] = 5;
    online_valid[1][column0] = 1'b1;
    online_target[1][column0] = 3;
    set_record(1, column0, 1, 5, 0, 1'b0);
    set_record(1, column1, 1, 5, 0, 1'b0);
    expect_writes[1] = $sformatf(" 0:5 %0d:3", column0);

    // Online column on bit 3 with recorded row 5 and no online row, cells (8, 1) and (9, 2).
    // (5, 3) needs a new row on row 5 and the cells a row and a column. R C R C gives row 8,
    // column 1 on bit 2, then row 5.
    add_cell(2, 8, 1);
    add_cell(2, 9, 2);
    online_valid[2][column0] = 1'b1;
    online_target[2][column0] = 3;
    set_record(2, column0, 1, 5, 0, 1'b0);
    expect_writes[2] = $sformatf(" 0:8 1:5 %0d:3 %0d:2", column0, column1);

    // Spare row 0 fails only at bit 3, under the column that the cover puts on bit 3, and spare
    // row 1 at bits 4 and 5. Row 7 and bit 3 are needed (two cells each), and row 0 is the row
    // whose recorded bit is then hidden.
    add_cell(3, 7, 1);
    add_cell(3, 7, 2);
    add_cell(3, 10, 3);
    add_cell(3, 20, 3);
    set_record(3, 0, 1, 3, 0, 1'b0);
    set_record(3, 1, 2, 4, 5, 1'b0);
    expect_writes[3] = $sformatf(" 0:7 %0d:3", column0);

    // The same cells with spare row 0 failing at bit 6, which no column of a two-spare cover
    // hides, so spare row 1 takes row 7 (found in the round with rows in descending order)
    add_cell(4, 7, 1);
    add_cell(4, 7, 2);
    add_cell(4, 10, 3);
    add_cell(4, 20, 3);
    set_record(4, 0, 1, 6, 0, 1'b0);
    set_record(4, 1, 0, 0, 0, 1'b0);
    expect_writes[4] = $sformatf(" 1:7 %0d:3", column0);

    // Bitline 3 fails in both spare rows and takes the must-repair column online, which hides
    // both recorded bits. R C R C then gives row 8 and spare column 1 on bit 2.
    add_cell(5, 8, 1);
    add_cell(5, 9, 2);
    online_valid[5][column0] = 1'b1;
    online_target[5][column0] = 3;
    set_record(5, 0, 1, 3, 0, 1'b0);
    set_record(5, 1, 1, 3, 0, 1'b0);
    expect_writes[5] = $sformatf(" 0:8 %0d:3 %0d:2", column0, column1);

    // Spare column 0 has MORE. The cover is a column on bit 3 and rows 30 and 40, so spare
    // column 1 takes bit 3.
    add_cell(6, 10, 3);
    add_cell(6, 20, 3);
    add_cell(6, 30, 4);
    add_cell(6, 40, 5);
    set_record(6, column0, SR, 50, 51, 1'b1);
    expect_writes[6] = $sformatf(" 0:30 1:40 %0d:3", column1);

    // Spare column 0 fails at rows 11 and 12. A column on bit 4 and row 9 cover the cells, and
    // column 0 there would bring two more cells for the one row left, so spare column 1 takes
    // bit 4 (found in the round with columns in descending order).
    add_cell(7, 9, 0);
    add_cell(7, 9, 6);
    add_cell(7, 15, 4);
    add_cell(7, 25, 4);
    set_record(7, column0, 2, 11, 12, 1'b0);
    expect_writes[7] = $sformatf(" 0:9 %0d:4", column1);

    // Both spare rows have MORE. Row 7's two cells and bit 3 would need three columns.
    add_cell(8, 7, 1);
    add_cell(8, 7, 2);
    add_cell(8, 10, 3);
    add_cell(8, 20, 3);
    set_record(8, 0, SC, 60, 61, 1'b1);
    set_record(8, 1, SC, 62, 63, 1'b1);
    expect_unrep[8] = 1'b1;

    // An online row with MORE can never be hidden, so the memory gets nothing
    mem_fail[9] = 1'b1;
    online_valid[9][0] = 1'b1;
    online_target[9][0] = 4;
    set_record(9, 0, SC, 1, 2, 1'b1);
    expect_unrep[9] = 1'b1;

    // A valid spare column 0 on bit 3 hides spare row 0's recorded bit 3, and row 1 would bring
    // (7, 6), so spare row 0 alone takes row 7
    old_valid[10][column0] = 1'b1;
    old_target[10][column0] = 3;
    add_cell(10, 7, 1);
    add_cell(10, 7, 2);
    set_record(10, 0, 1, 3, 0, 1'b0);
    set_record(10, 1, 1, 6, 0, 1'b0);
    expect_writes[10] = " 0:7";

    // Retest after pass 1 gave spare row 0 row 5. Bit 3 fails in rows 10 and 20 and needs a
    // column, spare column 0 and spare row 1 have MORE, and spare column 1 recorded row 5.
    // Row 0 is tested and moved row 5 away from the wordline of the spare test, so column 1 on
    // bit 3 is the cover.
    old_valid[11][0] = 1'b1;
    old_target[11][0] = 5;
    set_record(11, 0, 0, 0, 0, 1'b0);
    set_record(11, 1, SC, 60, 61, 1'b1);
    set_record(11, column0, SR, 50, 51, 1'b1);
    set_record(11, column1, 1, 5, 0, 1'b0);
    add_cell(11, 10, 3);
    add_cell(11, 20, 3);
    expect_writes[11] = $sformatf(" %0d:3", column1);

    // The same, with spare row 1 valid on row 5 since before the spare test. Row 5 then reads
    // the wordline of the spare test, column 1's recorded row stays open and nothing is left.
    old_valid[12][0] = 1'b1;
    old_target[12][0] = 5;
    old_valid[12][1] = 1'b1;
    old_target[12][1] = 5;
    set_record(12, 0, 0, 0, 0, 1'b0);
    set_record(12, column0, SR, 50, 51, 1'b1);
    set_record(12, column1, 1, 5, 0, 1'b0);
    add_cell(12, 10, 3);
    add_cell(12, 20, 3);
    expect_unrep[12] = 1'b1;

    for (int mem = 0; mem <= 12; mem++) test_free_spares(mem);
    run_pass('1, "spare-test records", cycles);
    for (int mem = 0; mem <= 12; mem++) begin
      check(writes_of(mem) == expect_writes[mem] && alloc_unrep[mem] == expect_unrep[mem],
            $sformatf("spare-test records: memory %0d wrote \"%s\" unrep %0b, \"%s\" unrep %0b expected",
                      mem, writes_of(mem), alloc_unrep[mem], expect_writes[mem],
                      expect_unrep[mem]));
    end
  endtask

  function automatic void clear_all();
    for (int mem = 0; mem < NM; mem++) clear_memory(mem);
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  int cycles;
  logic [NM-1:0] all_mems;

  initial begin
    all_mems = '1;
    rst_n = 1'b0;
    sched_alloc_start_p = 1'b0;
    sched_alloc_mask = '0;
    lane_bira_fail = '0;
    lane_bira_unrep = '0;
    lane_bira_new_valid = '0;
    lane_bira_new_target = '0;
    lane_bira_store_valid = '0;
    lane_bira_store_row = '0;
    lane_bira_store_bit = '0;
    lane_spare_tested = '0;
    lane_spare_count = '0;
    lane_spare_more = '0;
    lane_spare_pos = '0;
    apply_reset();
    check(!alloc_busy && !alloc_done_p && !alloc_wr_p && alloc_new == '0 && alloc_unrep == '0,
          "idle after reset");

    // No failing memory, then an empty mask
    clear_all();
    run_pass(all_mems, "no fail", cycles);
    check(write_mem.size() == 0 && cycles == 2, $sformatf("no fail: done after %0d cycles", cycles
          ));
    for (int mem = 0; mem < NM; mem++) random_memory(mem, 100);
    run_pass('0, "empty mask", cycles);
    check(write_mem.size() == 0, "empty mask: no write");

    // Online spares only: every one is written as the lane gave it
    clear_all();
    for (int mem = 0; mem < NM; mem++) begin
      mem_fail[mem] = 1'b1;
      for (int spare = 0; spare < S; spare++) begin
        if ((mem + spare) % 2 == 0) begin
          online_valid[mem][spare]  = 1'b1;
          online_target[mem][spare] = is_row(spare) ? (mem * 37 + spare) % (1 << TW) : mem % 72;
        end
      end
    end
    run_pass(all_mems, "online spares only", cycles);

    // Unrepairable flag from the lane wins over its online spares
    for (int mem = 0; mem < NM; mem += 3) mem_unrep[mem] = 1'b1;
    run_pass(all_mems, "lane unrepairable", cycles);

    if (E > 0) begin
      // A single cell takes a row, because the first ordering starts with a row
      clear_all();
      add_cell(1, 5, 3);
      run_pass(all_mems, "single cell", cycles);
      check(write_mem.size() == 1 && write_spare[0] == 0 && write_target[0] == 5,
            "single cell: spare row 0 on row 5");

      // Two cells on two rows and bits take a row and a column, because the covers with two
      // spares tie and the mixed ordering comes first, and two bitlines of three rows take
      // the two columns, the only cover with two spares
      clear_all();
      add_cell(1, 1, 1);
      add_cell(1, 2, 2);
      for (int row = 0; row < 3; row++) add_cell(2, 10 + row, 1);
      for (int row = 0; row < 3; row++) add_cell(2, 20 + row, 2);
      run_pass(all_mems, "spare order", cycles);
      check(
          write_mem.size() == 4 && write_mem[0] == 1 && write_spare[0] == 0 &&
            write_target[0] == 1 && write_spare[1] == 2 && write_target[1] == 2 &&
            write_mem[2] == 2 && write_spare[2] == 2 && write_target[2] == 1 &&
            write_mem[3] == 2 && write_spare[3] == 3 && write_target[3] == 2,
          "spare order: fewest spares, mixed ordering first, lowest spare first");

      // Example of the design notes: RCRC leaves (50, 6) open, and RCCR covers everything
      // with rows 5 and 50 and columns on bits 3 and 1, tied with CRCR and ranked before it
      clear_all();
      add_cell(0, 5, 3);
      add_cell(0, 12, 3);
      add_cell(0, 20, 3);
      add_cell(0, 5, 9);
      add_cell(0, 40, 1);
      add_cell(0, 41, 1);
      add_cell(0, 42, 1);
      add_cell(0, 50, 6);
      run_pass(all_mems, "design example", cycles);
      check(
          write_mem.size() == 4 && write_spare[0] == 0 && write_target[0] == 5 &&
            write_spare[1] == 1 && write_target[1] == 50 && write_spare[2] == 2 &&
            write_target[2] == 3 && write_spare[3] == 3 && write_target[3] == 1,
          "design example: rows 5 and 50, columns on bits 3 and 1");
      check(cycles == (S + 2) + 5 + 4, $sformatf("design example: %0d cycles", cycles));

      // An online spare reported on a valid entry is never written
      clear_all();
      old_valid[3][0] = 1'b1;
      old_target[3][0] = 6;
      online_valid[3][0] = 1'b1;
      online_target[3][0] = 7;
      add_cell(3, 7, 0);
      run_pass(all_mems, "online spare on a valid entry", cycles);
      check(write_mem.size() == 1 && write_spare[0] == 1 && write_target[0] == 7,
            "online spare on a valid entry: row 1 takes row 7 instead");

      // A bitline of eight rows needs a column, a wordline of eight bits a row
      clear_all();
      for (int row = 0; row < E; row++) add_cell(2, 100 + row, 9);
      for (int bit_index = 0; bit_index < E; bit_index++) add_cell(3, 40, bit_index);
      run_pass(all_mems, "bitline and wordline", cycles);

      // Two rows and two bits crossed: exactly the four spares
      clear_all();
      add_cell(4, 1, 1);
      add_cell(4, 2, 2);
      add_cell(4, 3, 3);
      add_cell(4, 4, 4);
      add_cell(5, 1, 1);
      add_cell(5, 2, 2);
      add_cell(5, 3, 3);
      add_cell(5, 4, 4);
      add_cell(5, 6, 6);
      run_pass(all_mems, "four and five diagonal cells", cycles);
      check(alloc_new[4] && !alloc_unrep[4] && alloc_unrep[5], "diagonal: four fit, five do not");

      // Faulty old column 0 on the bit: only column 1 above it or rows help
      clear_all();
      old_valid[6][SR]  = 1'b1;
      old_target[6][SR] = 9;
      for (int row = 0; row < 3; row++) add_cell(6, 20 + row, 9);
      old_valid[7][SR+1]  = 1'b1;
      old_target[7][SR+1] = 9;
      for (int row = 0; row < 3; row++) add_cell(7, 20 + row, 9);
      run_pass(all_mems, "faulty old column", cycles);
      check(alloc_new[6] && alloc_unrep[7], "faulty old column: column 1 repairs, nothing above 1");

      // Faulty old row 1 on the row: no row spare above it, so columns must cover
      clear_all();
      old_valid[8][1]  = 1'b1;
      old_target[8][1] = 77;
      add_cell(8, 77, 0);
      add_cell(8, 77, 1);
      old_valid[9][1]  = 1'b1;
      old_target[9][1] = 77;
      add_cell(9, 77, 0);
      add_cell(9, 77, 1);
      add_cell(9, 77, 2);
      old_valid[10][0]  = 1'b1;
      old_target[10][0] = 77;
      for (int bit_index = 0; bit_index < 5; bit_index++) add_cell(10, 77, bit_index);
      run_pass(all_mems, "faulty old row", cycles);
      check(alloc_new[8] && alloc_unrep[9] && alloc_new[10],
            "faulty old row: two columns, three bits too many, row 1 above row 0");

      // An online column on the bit keeps a row from covering it
      clear_all();
      online_valid[11][SR]  = 1'b1;
      online_target[11][SR] = 4;
      add_cell(11, 30, 4);
      add_cell(11, 31, 5);
      add_cell(11, 32, 5);
      add_cell(11, 33, 5);
      run_pass(all_mems, "online column", cycles);

      // Every failing memory with a full store that needs all four spares, for the cycle count
      clear_all();
      for (int mem = 0; mem < NM; mem++) begin
        add_cell(mem, 1, 1);
        add_cell(mem, 2, 2);
        add_cell(mem, 3, 3);
        add_cell(mem, 4, 4);
        add_cell(mem, 1, 5);
        add_cell(mem, 2, 6);
        add_cell(mem, 7, 3);
        add_cell(mem, 8, 4);
      end
      run_pass(all_mems, "every memory full", cycles);
      $display("every memory full: %0d memories, %0d writes, %0d cycles from start to done", NM,
               write_mem.size(), cycles);
      check(cycles == (S + 2) * NM + 5 + S, $sformatf(
            "every memory full: %0d cycles, (S+2)*NM+5+S expected", cycles));

      // The same with a record on a free spare of every memory: each memory takes every round.
      // Spare row 1 records bit 3, which the column of the only cover hides.
      for (int mem = 0; mem < NM; mem++) set_record(mem, 1, 1, 3, 0, 1'b0);
      run_pass(all_mems, "every memory full, with records", cycles);
      check(cycles == ROUNDS * (S + 2) * NM + 5 + S, $sformatf(
            "every memory full, with records: %0d cycles, ROUNDS*(S+2)*NM+5+S expected", cycles));

      ar3_cases();
    end else begin
      // Small shape: one spare row per memory, no store
      clear_all();
      for (int mem = 0; mem < NM; mem++) begin
        mem_fail[mem] = 1'b1;
        online_valid[mem][0] = 1'b1;
        online_target[mem][0] = 3 * mem + 1;
      end
      old_valid[2][0] = 1'b1;
      old_target[2][0] = 9;
      mem_unrep[2] = 1'b1;
      mem_unrep[5] = 1'b1;
      run_pass(all_mems, "small: online rows", cycles);
      check(
          write_mem.size() == NM - 2 && alloc_new == ~(NM'(1) << 2 | NM'(1) << 5) &&
            alloc_unrep == (NM'(1) << 2 | NM'(1) << 5),
          "small: rows written except where unrepairable");
      $display("small: online rows: %0d memories, %0d writes, %0d cycles from start to done", NM,
               write_mem.size(), cycles);
      check(cycles == (S + 2) * NM + 5 + 1, $sformatf(
            "small: %0d cycles, (S+2)*NM+6 expected", cycles));

      // A spare row with MORE is never given: memory 1 is unrepairable with its online row
      // there, and memory 2 keeps its row, whose stray count without TESTED is ignored
      clear_all();
      mem_fail[1] = 1'b1;
      online_valid[1][0] = 1'b1;
      online_target[1][0] = 4;
      set_record(1, 0, 0, 0, 0, 1'b1);
      mem_fail[2] = 1'b1;
      online_valid[2][0] = 1'b1;
      online_target[2][0] = 6;
      rec_count[2][0] = 1;
      rec_more[2][0] = 1'b1;
      run_pass(all_mems, "small: spare row with MORE", cycles);
      check(alloc_unrep == (NM'(1) << 1) && writes_of(2) == " 0:6",
            "small: spare row with MORE: memory 1 unrepairable, memory 2 gets row 6");
    end

    // Random passes, two of every three with records
    for (int pass = 0; pass < 600; pass++) begin
      for (int mem = 0; mem < NM; mem++) random_memory(mem, 70, pass % 3 != 0);
      run_pass((pass % 4 == 0) ? all_mems : NM'($urandom()), $sformatf("random pass %0d", pass),
               cycles);
    end

    // Reset in the middle of a pass leaves the allocator idle, and the next pass is whole
    for (int mem = 0; mem < NM; mem++) random_memory(mem, 100);
    drive_lanes();
    @(posedge clk);
    table_clear <= 1'b0;
    @(posedge clk);
    sched_alloc_mask <= '1;
    sched_alloc_start_p <= 1'b1;
    in_pass <= 1'b1;
    @(posedge clk);
    sched_alloc_start_p <= 1'b0;
    repeat (9) @(posedge clk);
    apply_reset();
    in_pass <= 1'b0;
    check(!alloc_busy && !alloc_wr_p && alloc_new == '0 && alloc_unrep == '0,
          "reset in a pass: idle");
    run_pass(all_mems, "pass after reset", cycles);

    check(write_bad == 0, "no write outside a pass or out of range");
    check(busy_bad == 0, "busy from start to done in every pass");
    $display("%0d passes, %0d repairable and %0d unrepairable memories, at most %0d cycles",
             pass_count, repairable_count, unrep_count, max_cycles);
    $display("tb_bira_alloc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bira_alloc failed");
    $finish;
  end

endmodule

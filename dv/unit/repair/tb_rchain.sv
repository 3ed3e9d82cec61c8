// Unit test of hb_rchain against a chain of serial repair port models

module tb_rchain;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int SR = HB_SPARE_ROWS;
  localparam int SC = HB_SPARE_COLS;
  localparam int S = SR + SC;
  localparam int NE = NM * S;
  localparam int TW = HB_TARGET_W;
  localparam int MAXLEN = 64;
  localparam int TIMEOUT = 20000;

  typedef logic [MAXLEN-1:0] field_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sched_chain_start_p;
  logic [NE-1:0] fuse_tab_valid;
  logic [NE*TW-1:0] fuse_tab_target;
  logic rep_shift;
  logic rep_update;
  logic rep_capture;
  logic rep_sdi_first;
  logic rep_sdo_last;
  logic rchain_busy;
  logic rchain_done_p;
  logic rchain_err_p;
  logic [4:0] rchain_err_mem;

  hb_rchain dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi_first(rep_sdi_first),
      .rep_sdo_last(rep_sdo_last),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .rchain_err_mem(rchain_err_mem)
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

  // Memory table
  function automatic int raw_of(input int mem);
    return int'(HB_MEM_RAW[16*mem+:16]);
  endfunction

  function automatic int bw_of(input int mem);
    return int'(HB_MEM_BW[16*mem+:16]);
  endfunction

  function automatic int target_bits(input int mem, input int spare);
    return (spare < SR) ? raw_of(mem) : bw_of(mem);
  endfunction

  function automatic int len_of(input int mem);
    return SR * (raw_of(mem) + 1) + SC * (bw_of(mem) + 1);
  endfunction

  function automatic int chain_length();
    int length = 0;
    for (int mem = 0; mem < NM; mem++) length += len_of(mem);
    return length;
  endfunction

  localparam int LEN = chain_length();

  function automatic field_t len_mask(input int mem);
    return (field_t'(1) << len_of(mem)) - 1;
  endfunction

  // Repair register of one memory from the table, spare fields from bit 0 up, each with its
  // target's low bits below its valid bit
  function automatic field_t register_of(input int mem);
    field_t value = '0;
    int offset = 0;
    for (int spare = 0; spare < S; spare++) begin
      int entry = mem * S + spare;
      int bits = target_bits(mem, spare);
      bit valid = fuse_tab_valid[entry];
      for (int index = 0; index < bits; index++) begin
        value[offset+index] = valid & fuse_tab_target[entry*TW+index];
      end
      value[offset+bits] = valid;
      offset += bits + 1;
    end
    return value;
  endfunction

  // Bits in shift order, from bit 0 of memory NM-1 to bit LEN-1 of memory 0
  bit expect_stream[$];
  int expect_owner[$];

  task automatic build_expect();
    expect_stream.delete();
    expect_owner.delete();
    for (int mem = NM - 1; mem >= 0; mem--) begin
      field_t value = register_of(mem);
      for (int index = 0; index < len_of(mem); index++) begin
        expect_stream.push_back(value[index]);
        expect_owner.push_back(mem);
      end
    end
  endtask

  // Serial repair ports, chained in index order
  field_t shift_reg[NM];
  field_t repair_reg[NM];
  field_t capture_flip[NM];
  field_t capture_force_mask[NM];
  field_t capture_force_value[NM];

  assign rep_sdo_last = shift_reg[NM-1][0];

  always @(posedge clk) begin
    field_t next[NM];
    for (int mem = 0; mem < NM; mem++) next[mem] = shift_reg[mem];
    if (rep_shift) begin
      for (int mem = 0; mem < NM; mem++) begin
        automatic bit serial_in = (mem == 0) ? rep_sdi_first : shift_reg[mem-1][0];
        next[mem] = shift_reg[mem] >> 1;
        next[mem][len_of(mem)-1] = serial_in;
      end
    end
    if (rep_update) begin
      for (int mem = 0; mem < NM; mem++) repair_reg[mem] <= shift_reg[mem] & len_mask(mem);
    end
    if (rep_capture) begin
      for (int mem = 0; mem < NM; mem++) begin
        automatic field_t seen = repair_reg[mem] ^ capture_flip[mem];
        next[mem] = ((seen & ~capture_force_mask[mem]) |
            (capture_force_value[mem] & capture_force_mask[mem])) & len_mask(mem);
      end
    end
    for (int mem = 0; mem < NM; mem++) shift_reg[mem] <= next[mem];
  end

  // Observed broadcast
  int cycle = 0;
  bit seen_pass1[$];
  bit seen_pass2[$];
  bit seen_out2[$];
  int update_cycles[$];
  int capture_cycles[$];
  int err_cycles[$];
  int err_mems[$];
  int done_cycles[$];
  int start_cycles[$];
  int busy_low_inside = 0;
  int sdi_without_shift = 0;
  bit in_broadcast = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      in_broadcast <= 1'b0;
    end else begin
      if (rep_shift) begin
        if (update_cycles.size() == 0) seen_pass1.push_back(rep_sdi_first);
        else begin
          seen_pass2.push_back(rep_sdi_first);
          seen_out2.push_back(rep_sdo_last);
        end
      end else if (rep_sdi_first) begin
        sdi_without_shift++;
      end
      if (rep_update) update_cycles.push_back(cycle);
      if (rep_capture) capture_cycles.push_back(cycle);
      if (rchain_err_p) begin
        err_cycles.push_back(cycle);
        err_mems.push_back(int'(rchain_err_mem));
      end
      if (rchain_done_p) done_cycles.push_back(cycle);
      if (sched_chain_start_p) start_cycles.push_back(cycle);
      if (in_broadcast && !rchain_busy && !rchain_done_p) busy_low_inside++;
      if (sched_chain_start_p) in_broadcast <= 1'b1;
      else if (rchain_done_p) in_broadcast <= 1'b0;
    end
  end

  // Stimulus helpers
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    sched_chain_start_p <= 1'b0;
    idle(3);
    check(!rep_shift && !rep_update && !rep_capture && !rep_sdi_first && !rchain_busy &&
              !rchain_done_p && !rchain_err_p, "outputs idle during reset");
    rst_n <= 1'b1;
    idle(2);
  endtask

  task automatic clear_faults();
    for (int mem = 0; mem < NM; mem++) begin
      capture_flip[mem] = '0;
      capture_force_mask[mem] = '0;
      capture_force_value[mem] = '0;
    end
  endtask

  task automatic random_table(input int valid_percent);
    for (int entry = 0; entry < NE; entry++) begin
      fuse_tab_valid[entry] = ($urandom_range(99, 0) < valid_percent);
      fuse_tab_target[entry*TW+:TW] = TW'($urandom);
    end
  endtask

  // The captured chain as it leaves in the second shift, and where it first differs
  function automatic int first_mismatch_owner();
    int position = 0;
    for (int mem = NM - 1; mem >= 0; mem--) begin
      field_t value = register_of(mem);
      field_t seen = (value ^ capture_flip[mem]) & ~capture_force_mask[mem] |
          (capture_force_value[mem] & capture_force_mask[mem]);
      for (int index = 0; index < len_of(mem); index++) begin
        if (seen[index] != value[index]) return mem;
        position++;
      end
    end
    return -1;
  endfunction

  int max_cycles = 0;

  task automatic broadcast(input string name);
    int start_cycle;
    int waited = 0;
    int owner;
    bit stream_ok = 1'b1;
    bit out_ok = 1'b1;
    bit regs_ok = 1'b1;
    build_expect();
    owner = first_mismatch_owner();
    seen_pass1.delete();
    seen_pass2.delete();
    seen_out2.delete();
    update_cycles.delete();
    capture_cycles.delete();
    err_cycles.delete();
    err_mems.delete();
    done_cycles.delete();
    busy_low_inside = 0;
    sdi_without_shift = 0;

    start_cycles.delete();
    @(posedge clk);
    sched_chain_start_p <= 1'b1;
    @(posedge clk);
    sched_chain_start_p <= 1'b0;
    while (done_cycles.size() == 0 && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    idle(4);
    start_cycle = (start_cycles.size() == 1) ? start_cycles[0] : 0;

    check(done_cycles.size() == 1 && start_cycles.size() == 1, {name, ": one done pulse"});
    if (done_cycles.size() != 1) return;
    check(seen_pass1.size() == LEN && seen_pass2.size() == LEN,
          $sformatf("%s: %0d and %0d shifts, expected %0d each", name, seen_pass1.size(),
                    seen_pass2.size(), LEN));
    for (int index = 0; index < LEN && index < seen_pass1.size(); index++) begin
      if (seen_pass1[index] != expect_stream[index]) stream_ok = 1'b0;
    end
    for (int index = 0; index < LEN && index < seen_pass2.size(); index++) begin
      if (seen_pass2[index] != expect_stream[index]) stream_ok = 1'b0;
    end
    check(stream_ok, {name, ": both shifts carry the table in chain order"});
    check(sdi_without_shift == 0, {name, ": serial data low outside shifts"});
    check(update_cycles.size() == 1 && capture_cycles.size() == 1 &&
              update_cycles[0] < capture_cycles[0], {name, ": one update, then one capture"});
    check(busy_low_inside == 0, {name, ": busy until done"});
    for (int mem = 0; mem < NM; mem++) begin
      if (repair_reg[mem] != register_of(mem)) regs_ok = 1'b0;
    end
    check(regs_ok, {name, ": every repair register equals its table entries"});
    if (owner < 0) begin
      for (int index = 0; index < LEN && index < seen_out2.size(); index++) begin
        if (seen_out2[index] != expect_stream[index]) out_ok = 1'b0;
      end
      check(out_ok, {name, ": readback leaves the chain unchanged"});
      check(err_cycles.size() == 0, {name, ": clean readback gives no error"});
    end else begin
      check(err_cycles.size() == 1, $sformatf("%s: one error pulse, seen %0d", name,
                                              err_cycles.size()));
      if (err_cycles.size() == 1) begin
        check(err_mems[0] == owner, $sformatf("%s: error names memory %0d, expected %0d", name,
                                              err_mems[0], owner));
        check(err_cycles[0] <= done_cycles[0], {name, ": error no later than done"});
      end
    end
    check(done_cycles[0] - start_cycle <= 2 * LEN + 16,
          $sformatf("%s: %0d cycles against %0d", name, done_cycles[0] - start_cycle,
                    2 * LEN + 16));
    if (done_cycles[0] - start_cycle > max_cycles) max_cycles = done_cycles[0] - start_cycle;
  endtask

  initial begin
    rst_n = 1'b0;
    sched_chain_start_p = 1'b0;
    fuse_tab_valid = '0;
    fuse_tab_target = '0;
    clear_faults();
    for (int mem = 0; mem < NM; mem++) begin
      shift_reg[mem]  = MAXLEN'({$urandom, $urandom});
      repair_reg[mem] = MAXLEN'({$urandom, $urandom});
    end
    do_reset();

    // Empty table clears stale repair registers
    broadcast("empty table");

    // Full table with every target bit random, so only the low bits may reach the chain
    random_table(100);
    broadcast("full table");

    for (int trial = 0; trial < 6; trial++) begin
      random_table($urandom_range(90, 10));
      broadcast($sformatf("random table %0d", trial));
    end

    // Alternating valid bits and all-ones targets
    for (int entry = 0; entry < NE; entry++) begin
      fuse_tab_valid[entry] = entry[0];
      fuse_tab_target[entry*TW+:TW] = '1;
    end
    broadcast("alternate entries");

    // One flipped bit in one memory's capture
    for (int trial = 0; trial < 8; trial++) begin
      int mem;
      int index;
      random_table(60);
      clear_faults();
      mem = (trial == 0) ? 0 : (trial == 1) ? NM - 1 : $urandom_range(NM - 1, 0);
      index = (trial == 2) ? 0 : (trial == 3) ? len_of(mem) - 1 : $urandom_range(len_of(mem) - 1, 0);
      capture_flip[mem][index] = 1'b1;
      broadcast($sformatf("memory %0d bit %0d flipped", mem, index));
    end

    // A stuck repair register bit, which shows only where the table disagrees
    for (int trial = 0; trial < 6; trial++) begin
      automatic int mem = $urandom_range(NM - 1, 0);
      automatic int index = $urandom_range(len_of(mem) - 1, 0);
      random_table(50);
      clear_faults();
      capture_force_mask[mem][index] = 1'b1;
      capture_force_value[mem][index] = trial[0];
      broadcast($sformatf("memory %0d bit %0d stuck at %0d", mem, index, trial[0]));
    end

    // Two faulty memories: the higher one's bits leave the chain first
    if (NM > 1) begin
      automatic int low = $urandom_range(NM - 2, 0);
      automatic int high = $urandom_range(NM - 1, low + 1);
      random_table(70);
      clear_faults();
      capture_flip[low][0] = 1'b1;
      capture_flip[high][len_of(high)-1] = 1'b1;
      broadcast($sformatf("memories %0d and %0d flipped", low, high));
      check(first_mismatch_owner() == high, "two faults: the higher memory is reported");
    end

    // Clean again after faults, then reset in the middle of a broadcast
    clear_faults();
    random_table(50);
    broadcast("clean after faults");
    @(posedge clk);
    sched_chain_start_p <= 1'b1;
    @(posedge clk);
    sched_chain_start_p <= 1'b0;
    idle($urandom_range(LEN, 5));
    do_reset();
    random_table(50);
    broadcast("broadcast after a reset inside one");

    // Back to back
    @(posedge clk);
    broadcast("back to back 1");
    broadcast("back to back 2");

    $display("broadcast: sum(LEN) %0d, at most %0d cycles from start to done, limit %0d", LEN,
             max_cycles, 2 * LEN + 16);
    $display("tb_rchain: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rchain failed");
    $finish;
  end

endmodule

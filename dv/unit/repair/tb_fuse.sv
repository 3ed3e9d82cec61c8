// Unit test of hb_fuse against a fuse macro model and a table model written from the
// specification

module tb_fuse;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int SR = HB_SPARE_ROWS;
  localparam int SC = HB_SPARE_COLS;
  localparam int S = SR + SC;
  localparam int NE = NM * S;
  localparam int TW = HB_TARGET_W;
  localparam int FW = HB_FUSE_WORDS;
  localparam int FAW = HB_FUSE_AW;
  localparam int NREC = FW / 2;
  localparam int TIMEOUT = 200000;
  localparam int PULSES_PER_RECORD = HB_FR_PAYLOAD_W + 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sched_fuse_load_p;
  logic fuse_load_done_p;
  logic acc_cmd_fuse_append_p;
  logic fuse_ctl_busy;
  logic fuse_loaded;
  logic fuse_err_p;
  logic rchain_busy;
  logic [31:0] fuse_status;
  logic alloc_wr_p;
  logic [4:0] alloc_wr_mem;
  logic [1:0] alloc_wr_spare;
  logic [TW-1:0] alloc_wr_target;
  logic [NE-1:0] fuse_tab_valid;
  logic [NE*TW-1:0] fuse_tab_target;
  logic [NE-1:0] fuse_tab_fused;
  logic acc_win_rd;
  logic [HB_REG_AW-1:0] acc_win_addr;
  logic [31:0] fuse_win_rdata;
  logic [FAW-1:0] fuse_addr;
  logic fuse_rd;
  logic [31:0] fuse_rdata;
  logic fuse_pgm;
  logic [4:0] fuse_pgm_bit;
  logic fuse_busy;

  hb_fuse dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(fuse_ctl_busy),
      .fuse_loaded(fuse_loaded),
      .fuse_err_p(fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .fuse_tab_fused(fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(fuse_win_rdata),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(fuse_busy)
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

  function automatic int width_of(input int mem);
    return int'(HB_MEM_WIDTH[16*mem+:16]);
  endfunction

  function automatic int target_limit(input int mem, input int spare);
    return (spare < SR) ? (1 << raw_of(mem)) : width_of(mem);
  endfunction

  // The fuse macro answers a read from the next cycle. A program pulse raises busy for a
  // chosen number of cycles, and the bit is blown when busy falls. Nothing here sees rst_n.
  logic [31:0] fuse_array[FW];
  logic [31:0] macro_rdata = 32'd0;
  logic macro_busy = 1'b0;
  int macro_left = 0;
  int macro_addr = 0;
  int macro_bit = 0;
  bit macro_weak = 1'b0;
  bit macro_stuck = 1'b0;
  int pulse_count = 0;
  int ignored_pulses = 0;

  int busy_min = 16;
  int busy_max = 200;
  int stuck_pulse = -1;
  int weak_pulse = -1;
  int weak_count = 1;
  int long_pulse = -1;
  int long_length = 0;
  int release_cycle = -1;

  assign fuse_rdata = macro_rdata;
  assign fuse_busy  = macro_busy;

  always @(posedge clk) begin
    if (fuse_rd) macro_rdata <= fuse_array[fuse_addr];
    if (macro_busy && !macro_stuck) begin
      macro_left <= macro_left - 1;
      if (macro_left == 1) begin
        if (!macro_weak) fuse_array[macro_addr][macro_bit] <= 1'b1;
        macro_busy <= 1'b0;
      end
    end
    if (fuse_pgm) begin
      if (macro_busy) begin
        ignored_pulses++;
      end else begin
        macro_busy  <= 1'b1;
        macro_addr  <= int'(fuse_addr);
        macro_bit   <= int'(fuse_pgm_bit);
        macro_weak  <= weak_pulse >= 0 && pulse_count >= weak_pulse &&
            pulse_count < weak_pulse + weak_count;
        macro_stuck <= (pulse_count == stuck_pulse);
        macro_left  <= (pulse_count == long_pulse) ? long_length :
            $urandom_range(busy_max, busy_min);
        pulse_count <= pulse_count + 1;
      end
    end
    if (macro_busy && macro_stuck && cycle == release_cycle) begin
      macro_stuck <= 1'b0;
      macro_left  <= 1;
    end
  end

  // Observed pin operations and pulses
  typedef struct {
    bit pgm;
    int addr;
    int bit_index;
  } op_t;

  int cycle = 0;
  op_t seen_ops[$];
  int pgm_cycles[$];
  int err_cycles[$];
  int done_count = 0;
  int done_cycle = 0;
  int load_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (fuse_pgm) begin
        seen_ops.push_back('{1'b1, int'(fuse_addr), int'(fuse_pgm_bit)});
        pgm_cycles.push_back(cycle);
      end
      if (fuse_rd) seen_ops.push_back('{1'b0, int'(fuse_addr), 0});
      if (fuse_err_p) err_cycles.push_back(cycle);
      if (fuse_load_done_p) begin
        done_count++;
        done_cycle = cycle;
      end
      if (sched_fuse_load_p) load_cycle = cycle;
    end
  end

  // Chain busy from outside, only for FUSE_STATUS.BUSY
  bit chain_toggle = 1'b1;
  always @(posedge clk) begin
    if (chain_toggle && $urandom_range(15, 0) == 0) rchain_busy <= ~rchain_busy;
  end

  // Table model
  bit model_valid[NE];
  bit model_fused[NE];
  int model_target[NE];
  int model_used;
  int model_bad;
  bit model_loaded;

  function automatic void model_clear();
    for (int entry = 0; entry < NE; entry++) begin
      model_valid[entry]  = 1'b0;
      model_fused[entry]  = 1'b0;
      model_target[entry] = 0;
    end
    model_used   = 0;
    model_bad    = 0;
    model_loaded = 1'b0;
  endfunction

  // Record words
  function automatic logic [31:0] payload_of(input int mem, input int spare, input int target);
    return 32'(mem) | (32'(spare) << HB_FR_SPARE_LSB) | (32'(target) << HB_FR_TARGET_LSB);
  endfunction

  function automatic logic [31:0] complement_of(input logic [31:0] payload);
    return {2'b11, 10'd0, ~payload[19:0]};
  endfunction

  // Whether a record passes the check of the fuse load
  function automatic bit record_loads(input logic [31:0] word0, input logic [31:0] word1);
    int mem = int'(word0[4:0]);
    int spare = int'(word0[6:5]);
    int target = int'(word0[19:7]);
    if (word0[31:20] != 0) return 1'b0;
    if (word1[19:0] != ~word0[19:0]) return 1'b0;
    if (word1[29:20] != 0) return 1'b0;
    if (word1[31:30] != 2'b11) return 1'b0;
    if (mem >= NM || spare >= S) return 1'b0;
    if (target >= target_limit(mem, spare)) return 1'b0;
    if (model_valid[mem*S+spare]) return 1'b0;
    return 1'b1;
  endfunction

  int model_bad_records[$];
  int model_reads;

  // Fuse load on the model, up to the first blank record or the end of the array
  function automatic void model_load();
    model_bad_records.delete();
    model_reads = 0;
    for (int record = 0; record < NREC; record++) begin
      logic [31:0] word0 = fuse_array[2*record];
      logic [31:0] word1 = fuse_array[2*record+1];
      model_reads += 2;
      if (word0 == 0 && word1 == 0) break;
      model_used++;
      if (record_loads(word0, word1)) begin
        int entry = int'(word0[4:0]) * S + int'(word0[6:5]);
        model_valid[entry]  = 1'b1;
        model_fused[entry]  = 1'b1;
        model_target[entry] = int'(word0[19:7]);
      end else begin
        model_bad++;
        model_bad_records.push_back(record);
      end
    end
    model_loaded = 1'b1;
  endfunction

  function automatic bit table_matches(output string where);
    for (int entry = 0; entry < NE; entry++) begin
      if (fuse_tab_valid[entry] != model_valid[entry] || fuse_tab_fused[entry] != model_fused[entry] ||
          (model_valid[entry] && int'(fuse_tab_target[entry*TW+:TW]) != model_target[entry]) ||
          (!model_valid[entry] && fuse_tab_target[entry*TW+:TW] != 0)) begin
        where = $sformatf(
            "entry %0d (memory %0d spare %0d): valid %0d fused %0d target %0d, expected %0d %0d %0d",
            entry,
            entry / S,
            entry % S,
            fuse_tab_valid[entry],
            fuse_tab_fused[entry],
            fuse_tab_target[entry*TW+:TW],
            model_valid[entry],
            model_fused[entry],
            model_target[entry]
        );
        return 1'b0;
      end
    end
    where = "";
    return 1'b1;
  endfunction

  task automatic check_state(input string name);
    string where;
    check(table_matches(where), {name, ": table ", where});
    check(fuse_loaded == model_loaded && fuse_status[HB_FS_LOADED] == model_loaded,
          {name, ": LOADED"});
    check(int'(fuse_status[HB_FS_USED_LSB+:8]) == model_used,
          $sformatf("%s: USED %0d, expected %0d", name, fuse_status[HB_FS_USED_LSB+:8],
                    model_used));
    check(int'(fuse_status[HB_FS_BAD_LSB+:8]) == model_bad,
          $sformatf("%s: BAD %0d, expected %0d", name, fuse_status[HB_FS_BAD_LSB+:8], model_bad));
    check(fuse_status[31:24] == 0 && fuse_status[7:2] == 0, {name, ": FUSE_STATUS reserved bits"});
  endtask

  // Array contents
  function automatic void array_blank();
    for (int word = 0; word < FW; word++) fuse_array[word] = 32'd0;
  endfunction

  function automatic void put_record(input int record, input logic [31:0] word0,
                                     input logic [31:0] word1);
    fuse_array[2*record]   = word0;
    fuse_array[2*record+1] = word1;
  endfunction

  int free_entries[$];

  function automatic void list_free(input bit taken[NE]);
    free_entries.delete();
    for (int entry = 0; entry < NE; entry++) if (!taken[entry]) free_entries.push_back(entry);
    free_entries.shuffle();
  endfunction

  function automatic int legal_target(input int mem, input int spare);
    int limit = target_limit(mem, spare);
    case ($urandom_range(3, 0))
      0: return 0;
      1: return limit - 1;
      default: return $urandom_range(limit - 1, 0);
    endcase
  endfunction

  // A record of the chosen bad kind, or 0 when the build cannot express that kind
  function automatic bit bad_record(input int kind, input int mem, input int spare,
                                    input int target, output logic [31:0] word0,
                                    output logic [31:0] word1);
    word0 = payload_of(mem, spare, target);
    word1 = complement_of(word0);
    case (kind)
      0: word0[20+$urandom_range(11, 0)] = 1'b1;
      1: word1[$urandom_range(19, 0)] ^= 1'b1;
      2: word1[20+$urandom_range(9, 0)] = 1'b1;
      3: word1[31:30] = 2'b00;
      4: word1[31:30] = 2'b01;
      5: word1[31:30] = 2'b10;
      6: begin
        if (NM >= 32) return 1'b0;
        word0 = payload_of($urandom_range(31, NM), spare, target);
        word1 = complement_of(word0);
      end
      7: begin
        if (S >= 4) return 1'b0;
        word0 = payload_of(mem, $urandom_range(3, S), target);
        word1 = complement_of(word0);
      end
      8: begin
        if (raw_of(mem) >= TW) return 1'b0;
        word0 = payload_of(mem, 0, target_limit(mem, 0) + $urandom_range(1, 0));
        word1 = complement_of(word0);
      end
      9: begin
        if (SC == 0) return 1'b0;
        word0 = payload_of(mem, SR, width_of(mem) + $urandom_range(3, 0));
        word1 = complement_of(word0);
      end
      10: word0 = 32'd0;
      11: word1 = 32'd0;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  localparam int BAD_KINDS = 12;

  // Stimulus helpers
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    sched_fuse_load_p <= 1'b0;
    acc_cmd_fuse_append_p <= 1'b0;
    alloc_wr_p <= 1'b0;
    acc_win_rd <= 1'b0;
    idle(3);
    check(!fuse_rd && !fuse_pgm && !fuse_ctl_busy && !fuse_loaded && fuse_tab_valid == '0 &&
              fuse_tab_fused == '0 && fuse_tab_target == '0 && fuse_status[31:1] == 0,
          "outputs and table clear during reset");
    rst_n <= 1'b1;
    model_clear();
    idle(2);
  endtask

  task automatic wait_idle(input string name);
    int waited = 0;
    @(posedge clk);
    while (fuse_ctl_busy && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(!fuse_ctl_busy, {name, ": controller returns to idle"});
    idle(2);
  endtask

  task automatic wait_macro();
    for (int waited = 0; waited < TIMEOUT && fuse_busy; waited++) @(posedge clk);
    check(!fuse_busy, "macro busy falls");
    idle(2);
  endtask

  int longest_load = 0;

  task automatic load(input string name);
    bit reads_ok = 1'b1;
    seen_ops.delete();
    err_cycles.delete();
    done_count = 0;
    @(posedge clk);
    sched_fuse_load_p <= 1'b1;
    @(posedge clk);
    sched_fuse_load_p <= 1'b0;
    wait_idle(name);
    model_load();
    check(done_count == 1, $sformatf("%s: %0d done pulses", name, done_count));
    if (done_cycle - load_cycle > longest_load) longest_load = done_cycle - load_cycle;
    check(err_cycles.size() == model_bad, $sformatf(
          "%s: %0d fuse errors, expected %0d", name, err_cycles.size(), model_bad));
    if (seen_ops.size() != model_reads) reads_ok = 1'b0;
    for (int index = 0; index < seen_ops.size() && reads_ok; index++) begin
      if (seen_ops[index].pgm || seen_ops[index].addr != index) reads_ok = 1'b0;
    end
    check(reads_ok, $sformatf("%s: reads words 0 to %0d in order, seen %0d operations", name,
                              model_reads - 1, seen_ops.size()));
    check_state(name);
  endtask

  task automatic alloc(input int entry, input int target);
    @(posedge clk);
    alloc_wr_p <= 1'b1;
    alloc_wr_mem <= 5'(entry / S);
    alloc_wr_spare <= 2'(entry % S);
    alloc_wr_target <= TW'(target);
    @(posedge clk);
    alloc_wr_p <= 1'b0;
    alloc_wr_mem <= 5'($urandom);
    alloc_wr_spare <= 2'($urandom);
    alloc_wr_target <= TW'($urandom);
    model_valid[entry]  = 1'b1;
    model_target[entry] = target;
  endtask

  // Append on the model. It issues the operations of the specification against its own
  // copy of the array and stops where a time-out or a read-back mismatch would.
  op_t expect_ops[$];
  int expect_done[$];
  int expect_used;
  bit expect_failure;

  typedef struct {
    int stuck_at;
    int long_at;
    int long_length;
    int weak_at;
    int weak_count;
    bit blocked;
    int release_after;
  } fault_t;

  // A busy left over from an earlier append that drops release_after cycles after the
  // command. The model takes it as no fault, so it is only used below the time-out.
  localparam fault_t NO_FAULT = '{-1, -1, 0, -1, 1, 1'b0, -1};

  // Leaves the macro busy after an append whose pulse got stuck
  bit keep_stuck = 1'b0;
  int command_cycle = 0;

  function automatic void expect_append(input fault_t fault);
    logic [31:0] predicted[FW];
    int record = model_used;
    int pulses = 0;
    bit used;
    for (int word = 0; word < FW; word++) predicted[word] = fuse_array[word];

    // A bit still blowing from an earlier time-out lands before the next pulse
    if (macro_busy && !macro_weak && (!macro_stuck || fault.release_after >= 0)) begin
      predicted[macro_addr][macro_bit] = 1'b1;
    end
    expect_ops.delete();
    expect_done.delete();
    expect_used = 0;
    expect_failure = 1'b0;
    for (int entry = 0; entry < NE; entry++) begin
      logic [31:0] words[2];
      if (!model_valid[entry] || model_fused[entry]) continue;
      if (record >= NREC) begin
        expect_failure = 1'b1;
        return;
      end
      words[0] = payload_of(entry / S, entry % S, model_target[entry]);
      words[1] = complement_of(words[0]);
      used = 1'b0;

      // Word 2k, word 2k+1 below the commit field, then the commit field
      for (int phase = 0; phase < 3; phase++) begin
        int word = (phase == 0) ? 0 : 1;
        int first = (phase == 2) ? 30 : 0;
        int last = (phase == 1) ? 29 : 31;
        logic [31:0] wanted = (phase == 1) ? {2'b00, words[1][29:0]} : words[word];
        for (int index = first; index <= last; index++) begin
          if (!words[word][index]) continue;
          if (fault.blocked) begin
            expect_failure = 1'b1;
            return;
          end
          expect_ops.push_back('{1'b1, 2 * record + word, index});
          if (pulses == fault.stuck_at ||
              (pulses == fault.long_at && fault.long_length >= HB_FUSE_PGM_TIMEOUT)) begin
            expect_failure = 1'b1;
            return;
          end
          if (fault.weak_at < 0 || pulses < fault.weak_at ||
              pulses >= fault.weak_at + fault.weak_count) begin
            predicted[2*record+word][index] = 1'b1;
          end
          pulses++;
        end
        // The record is used from its first read-back with a 1 bit, right or wrong
        if (phase < 2) begin
          expect_ops.push_back('{1'b0, 2 * record + word, 0});
          if (!used && predicted[2*record+word] != 0) expect_used++;
          used = used || predicted[2*record+word] != 0;
          if (predicted[2*record+word] != wanted) begin
            expect_failure = 1'b1;
            return;
          end
        end else begin
          for (int back = 0; back < 2; back++) begin
            expect_ops.push_back('{1'b0, 2 * record + back, 0});
            if (!used && predicted[2*record+back] != 0) expect_used++;
            used = used || predicted[2*record+back] != 0;
            if (predicted[2*record+back] != words[back]) begin
              expect_failure = 1'b1;
              return;
            end
          end
        end
      end
      expect_done.push_back(entry);
      record++;
    end
  endfunction

  function automatic bit same_op(input op_t seen, input op_t want);
    return seen.pgm == want.pgm && seen.addr == want.addr &&
        (!seen.pgm || seen.bit_index == want.bit_index);
  endfunction

  // The last two reads of a record may come in either order
  function automatic bit ops_match(output string where);
    where = "";
    if (seen_ops.size() != expect_ops.size()) begin
      where = $sformatf("%0d operations, expected %0d", seen_ops.size(), expect_ops.size());
    end
    for (int index = 0; index < seen_ops.size() && index < expect_ops.size(); index++) begin
      if (!same_op(seen_ops[index], expect_ops[index])) begin
        if (index + 1 < seen_ops.size() && index + 1 < expect_ops.size() && !seen_ops[index].pgm &&
            same_op(seen_ops[index], expect_ops[index+1]) &&
            same_op(seen_ops[index+1], expect_ops[index])) begin
          index++;
        end else begin
          where = $sformatf("operation %0d: %s %0d.%0d, expected %s %0d.%0d", index,
                            seen_ops[index].pgm ? "program" : "read", seen_ops[index].addr,
                            seen_ops[index].bit_index, expect_ops[index].pgm ? "program" : "read",
                            expect_ops[index].addr, expect_ops[index].bit_index);
          return 1'b0;
        end
      end
    end
    return where == "";
  endfunction

  // Payload of the first soft entry, which the next append programs first
  function automatic bit first_payload_zero();
    for (int entry = 0; entry < NE; entry++) begin
      if (model_valid[entry] && !model_fused[entry]) begin
        return payload_of(entry / S, entry % S, model_target[entry]) == 0;
      end
    end
    return 1'b0;
  endfunction

  task automatic append(input string name, input fault_t fault);
    int base;
    string where;

    // A payload of 0 reads word 2k back without a pulse, so without a wait for busy. A bit
    // still blowing there from an earlier time-out could land after that read, where the
    // model cannot place it, so we let it land first.
    if (macro_busy && !macro_stuck && first_payload_zero()) wait_macro();
    base = pulse_count;
    expect_append(fault);
    stuck_pulse = (fault.stuck_at >= 0) ? base + fault.stuck_at : -1;
    long_pulse = (fault.long_at >= 0) ? base + fault.long_at : -1;
    long_length = fault.long_length;
    weak_pulse = (fault.weak_at >= 0) ? base + fault.weak_at : -1;
    weak_count = fault.weak_count;
    seen_ops.delete();
    pgm_cycles.delete();
    err_cycles.delete();
    ignored_pulses = 0;
    @(posedge clk);
    acc_cmd_fuse_append_p <= 1'b1;
    @(posedge clk);
    acc_cmd_fuse_append_p <= 1'b0;
    command_cycle = cycle;
    if (fault.release_after >= 0) release_cycle = cycle + fault.release_after;
    wait_idle(name);

    check(ops_match(where), {name, ": pin operations ", where});
    check(ignored_pulses == 0, {name, ": no program pulse while busy"});
    check(err_cycles.size() == (expect_failure ? 1 : 0), $sformatf(
          "%s: %0d fuse errors, expected %0d", name, err_cycles.size(), expect_failure ? 1 : 0));
    if (expect_failure && err_cycles.size() == 1 && pgm_cycles.size() > 0 && !fault.blocked &&
        (fault.stuck_at >= 0 || fault.long_length >= HB_FUSE_PGM_TIMEOUT)) begin
      int gap = err_cycles[0] - pgm_cycles[pgm_cycles.size()-1];
      check(gap >= HB_FUSE_PGM_TIMEOUT && gap <= HB_FUSE_PGM_TIMEOUT + 4,
            $sformatf("%s: time-out %0d cycles after the pulse", name, gap));
    end

    // A bit held by a busy macro is due no earlier than the command
    if (fault.blocked && err_cycles.size() == 1) begin
      int gap = err_cycles[0] - command_cycle;
      check(gap >= HB_FUSE_PGM_TIMEOUT, $sformatf(
            "%s: time-out %0d cycles after the command", name, gap));
    end

    // Only completed records are fused
    foreach (expect_done[index]) model_fused[expect_done[index]] = 1'b1;
    model_used += expect_used;
    check_state(name);
    stuck_pulse = -1;
    long_pulse  = -1;
    weak_pulse = -1;
    weak_count = 1;
    release_cycle = -1;
    if (!keep_stuck) macro_stuck = 1'b0;
  endtask

  // Reset and load again. Every entry fused before the reset must come back with its target,
  // and USED grows only by the free record at USED, when some bit of it has blown.
  task automatic reload_keeps(input string name);
    bit fused_before[NE];
    int target_before[NE];
    int used_before = int'(fuse_status[HB_FS_USED_LSB+:8]);
    int used_after;
    int grown = 0;
    bit lost = 1'b0;
    for (int entry = 0; entry < NE; entry++) begin
      fused_before[entry] = fuse_tab_fused[entry];
      target_before[entry] = int'(fuse_tab_target[entry*TW+:TW]);
    end
    do_reset();
    wait_macro();
    if (used_before < NREC &&
        (fuse_array[2*used_before] != 0 || fuse_array[2*used_before+1] != 0)) begin
      grown = 1;
    end
    load(name);
    for (int entry = 0; entry < NE; entry++) begin
      if (fused_before[entry] &&
          !(fuse_tab_valid[entry] && fuse_tab_fused[entry] &&
            int'(fuse_tab_target[entry*TW+:TW]) == target_before[entry])) begin
        lost = 1'b1;
      end
    end
    used_after = int'(fuse_status[HB_FS_USED_LSB+:8]);
    check(!lost, {name, ": every entry fused before the reset is fused again"});
    check(used_after == used_before + grown,
          $sformatf("%s: USED %0d after the load, expected %0d", name, used_after,
                    used_before + grown));
  endtask

  function automatic fault_t stuck_fault(input int at);
    fault_t fault = NO_FAULT;
    fault.stuck_at = at;
    return fault;
  endfunction

  function automatic fault_t long_fault(input int at, input int length);
    fault_t fault = NO_FAULT;
    fault.long_at = at;
    fault.long_length = length;
    return fault;
  endfunction

  function automatic fault_t blocked_fault();
    fault_t fault = NO_FAULT;
    fault.blocked = 1'b1;
    return fault;
  endfunction

  function automatic fault_t weak_fault(input int at);
    fault_t fault = NO_FAULT;
    fault.weak_at = at;
    return fault;
  endfunction

  function automatic fault_t weak_run(input int at, input int count);
    fault_t fault = NO_FAULT;
    fault.weak_at = at;
    fault.weak_count = count;
    return fault;
  endfunction

  function automatic fault_t released_fault(input int after);
    fault_t fault = NO_FAULT;
    fault.release_after = after;
    return fault;
  endfunction

  // Window data in the cycle after each read and zero otherwise
  bit win_monitor = 1'b0;
  logic [31:0] win_expect = 32'd0;
  int win_reads = 0;
  int win_wrong = 0;

  function automatic logic [31:0] window_value(input logic [HB_REG_AW-1:0] addr);
    logic [31:0] value = 32'd0;
    int mem = int'(addr[8:4]);
    int spare = int'(addr[3:2]);
    if (addr[11:9] == HB_REG_REPAIR[11:9] && mem < NM && spare < S) begin
      int entry = mem * S + spare;
      value[HB_REP_VALID] = model_valid[entry];
      value[HB_REP_FUSED] = model_fused[entry];
      if (model_valid[entry]) value[TW-1:0] = TW'(model_target[entry]);
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (win_monitor) begin
      if (fuse_win_rdata != win_expect) begin
        win_wrong++;
        if (win_wrong < 5) $display("window: read %08h, expected %08h", fuse_win_rdata, win_expect);
      end
      if (acc_win_rd) win_reads++;
      win_expect <= acc_win_rd ? window_value(acc_win_addr) : 32'd0;
    end else begin
      win_expect <= 32'd0;
    end
  end

  function automatic logic [HB_REG_AW-1:0] random_window_addr();
    case ($urandom_range(5, 0))
      0: return HB_REG_PROG + 12'($urandom_range(127, 0) * 4);
      1: return HB_REG_LOG + 12'($urandom_range(511, 0) * 4);
      2: return HB_REG_PARAM + 12'($urandom_range(15, 0) * 4);
      3: return HB_REG_REPAIR + 12'($urandom_range(31, 0) * 16 + $urandom_range(3, 0) * 4);
      default:
      return HB_REG_REPAIR + 12'($urandom_range(NM - 1, 0) * 16 + $urandom_range(S - 1, 0) * 4);
    endcase
  endfunction

  task automatic window_reads(input string name, input int count);
    win_reads = 0;
    win_wrong = 0;
    @(posedge clk);
    win_monitor <= 1'b1;
    for (int index = 0; index < count; index++) begin
      @(posedge clk);
      acc_win_rd   <= ($urandom_range(3, 0) != 0);
      acc_win_addr <= random_window_addr();
    end
    @(posedge clk);
    acc_win_rd <= 1'b0;
    idle(3);
    win_monitor <= 1'b0;
    check(win_wrong == 0 && win_reads > 0, $sformatf(
          "%s: %0d window reads, %0d wrong cycles", name, win_reads, win_wrong));
  endtask

  // Every mapped window entry once
  task automatic window_sweep(input string name);
    win_reads = 0;
    win_wrong = 0;
    @(posedge clk);
    win_monitor <= 1'b1;
    for (int entry = 0; entry < NE; entry++) begin
      @(posedge clk);
      acc_win_rd   <= 1'b1;
      acc_win_addr <= HB_REG_REPAIR + 12'((entry / S) * 16 + (entry % S) * 4);
    end
    @(posedge clk);
    acc_win_rd <= 1'b0;
    idle(3);
    win_monitor <= 1'b0;
    check(win_wrong == 0 && win_reads == NE, $sformatf(
          "%s: every entry read, %0d wrong cycles", name, win_wrong));
  endtask

  // A fresh array of good records on distinct entries, blank after them
  task automatic good_array(input int count);
    bit taken[NE];
    for (int entry = 0; entry < NE; entry++) taken[entry] = 1'b0;
    array_blank();
    list_free(taken);
    for (int record = 0; record < count && record < free_entries.size(); record++) begin
      int entry = free_entries[record];
      logic [31:0] word0 = payload_of(entry / S, entry % S, legal_target(entry / S, entry % S));
      put_record(record, word0, complement_of(word0));
    end
  endtask

  // Soft entries on free entries of the table
  task automatic alloc_some(input int count);
    list_free(model_valid);
    for (int index = 0; index < count && index < free_entries.size(); index++) begin
      int entry = free_entries[index];
      alloc(entry, legal_target(entry / S, entry % S));
    end
    idle(1);
  endtask

  task automatic mixed_array(input int count, output int bad_kinds_used);
    bit taken[NE];
    int good[$];
    bad_kinds_used = 0;
    for (int entry = 0; entry < NE; entry++) taken[entry] = 1'b0;
    array_blank();
    for (int record = 0; record < count; record++) begin
      logic [31:0] word0;
      logic [31:0] word1;
      int kind = $urandom_range(BAD_KINDS + 3, 0);
      list_free(taken);
      if (record < BAD_KINDS) kind = record;
      if (kind == BAD_KINDS && good.size() > 0) begin
        // Duplicate of an earlier good record
        int earlier = good[$urandom_range(good.size() - 1, 0)];
        put_record(record, fuse_array[2*earlier], fuse_array[2*earlier+1]);
        continue;
      end
      if (kind < BAD_KINDS && free_entries.size() > 0) begin
        int entry = free_entries[0];
        int mem = entry / S;
        int spare = entry % S;
        if (bad_record(kind, mem, spare, legal_target(mem, spare), word0, word1)) begin
          put_record(record, word0, word1);
          bad_kinds_used++;
          continue;
        end
      end
      if (free_entries.size() > 0) begin
        int entry = free_entries[0];
        word0 = payload_of(entry / S, entry % S, legal_target(entry / S, entry % S));
        put_record(record, word0, complement_of(word0));
        taken[entry] = 1'b1;
        good.push_back(record);
      end else begin
        void'(bad_record(3, 0, 0, 0, word0, word1));
        put_record(record, word0, word1);
      end
    end
  endtask

  initial begin
    int kinds;
    rst_n = 1'b0;
    sched_fuse_load_p = 1'b0;
    acc_cmd_fuse_append_p = 1'b0;
    rchain_busy = 1'b0;
    alloc_wr_p = 1'b0;
    alloc_wr_mem = '0;
    alloc_wr_spare = '0;
    alloc_wr_target = '0;
    acc_win_rd = 1'b0;
    acc_win_addr = '0;
    array_blank();
    model_clear();
    do_reset();

    // Blank fuses, then a second load request that reads nothing
    load("blank fuses");
    seen_ops.delete();
    done_count = 0;
    @(posedge clk);
    sched_fuse_load_p <= 1'b1;
    @(posedge clk);
    sched_fuse_load_p <= 1'b0;
    idle(4);
    check(done_count == 1 && seen_ops.size() == 0 && !fuse_ctl_busy,
          "second load request: done at once, no read");
    window_sweep("blank table");
    window_reads("blank table", 40);

    // Good records
    for (int trial = 0; trial < 3; trial++) begin
      do_reset();
      good_array($urandom_range((NE < NREC - 1) ? NE : NREC - 1, 1));
      load($sformatf("good records %0d", trial));
      window_sweep($sformatf("good records %0d", trial));
      window_reads($sformatf("good records %0d", trial), 60);
    end

    // Every kind of bad record among good ones and duplicates
    for (int trial = 0; trial < 4; trial++) begin
      do_reset();
      mixed_array((trial == 0) ? NREC - 1 : $urandom_range(NREC - 1, BAD_KINDS + 1), kinds);
      load($sformatf("bad records %0d (%0d bad kinds placed)", trial, kinds));
      check(model_bad > 0, "bad records: some records refused");
    end

    // Full array without a blank record, read to the end
    do_reset();
    good_array(NE);
    for (int record = NE; record < NREC; record++) begin
      automatic logic [31:0] word0 = payload_of(0, 0, 0);
      put_record(record, word0, complement_of(word0));
    end
    load("full array of good records");
    check(model_used == NREC, "full array: every record used");
    do_reset();
    mixed_array(NREC, kinds);
    load("full array with bad records");
    check(model_used == NREC, "full array with bad records: every record used");

    // Full array with one entry left free for the allocator
    do_reset();
    good_array(NE - 1);
    for (int record = NE - 1; record < NREC; record++) begin
      automatic logic [31:0] word0;
      automatic logic [31:0] word1;
      void'(bad_record(3, 0, 0, 0, word0, word1));
      put_record(record, word0, word1);
    end
    load("full array, one entry free");
    alloc_some(1);
    append("append with no free record", NO_FAULT);
    check(model_used == NREC && err_cycles.size() == 1 && seen_ops.size() == 0,
          "no free record: fuse error and no operation");

    // Allocator writes become soft entries
    do_reset();
    good_array($urandom_range(NE / 2, 1));
    load("before allocation");
    alloc_some((NE > 8) ? 8 : NE / 2);
    check_state("after allocation");
    window_sweep("soft entries");
    window_reads("soft entries", 80);

    // Appends of several soft entries with the exact bit order and read-backs
    append("append of soft entries", NO_FAULT);
    window_sweep("after append");
    do_reset();
    load("load after append");
    check(model_bad == 0, "load after append: no bad record");
    alloc_some(2);
    append("second append", NO_FAULT);

    // Busy time-outs and the busy length at the limit
    do_reset();
    good_array(2);
    load("before time-outs");
    alloc_some(3);
    append("busy falls one cycle before the time-out",
           long_fault(1, HB_FUSE_PGM_TIMEOUT - 1));
    alloc_some(3);
    append("busy stuck on a payload bit", stuck_fault(3));
    wait_macro();
    append("append after a time-out", stuck_fault(PULSES_PER_RECORD + 4));
    wait_macro();
    append("busy one cycle too long", long_fault(2, HB_FUSE_PGM_TIMEOUT));
    check(err_cycles.size() == 1, "busy one cycle too long: time-out");
    append("append while busy from the time-out", NO_FAULT);
    do_reset();
    load("load after time-outs");

    // A macro that stays busy from an earlier pulse
    do_reset();
    good_array(1);
    load("before the busy macro");
    alloc_some(2);
    keep_stuck = 1'b1;
    append("busy stuck on the first bit", stuck_fault(0));
    keep_stuck = 1'b0;
    append("append while the macro stays busy", blocked_fault());
    check(err_cycles.size() == 1 && pgm_cycles.size() == 0, $sformatf(
          "macro stays busy: %0d fuse errors and %0d pulses, expected 1 and 0",
          err_cycles.size(), pgm_cycles.size()));
    macro_stuck = 1'b0;
    wait_macro();
    append("append once the macro is free", NO_FAULT);
    begin
      bit fused_before[NE];
      bit kept = 1'b1;
      for (int entry = 0; entry < NE; entry++) fused_before[entry] = fuse_tab_fused[entry];
      do_reset();
      load("load after the busy macro");
      for (int entry = 0; entry < NE; entry++)
        if (fused_before[entry] && !(fuse_tab_valid[entry] && fuse_tab_fused[entry])) kept = 1'b0;
      check(kept && fused_before.sum() with (int'(item)) > 0,
            "busy macro: every entry fused before the reset is fused after the next load");
    end

    // The first pulse of an append waits for a left-over busy that falls between half the
    // time-out and the time-out. Memory 1 sets payload bit 0, so that bit is due a few
    // cycles after the command.
    do_reset();
    wait_macro();
    array_blank();
    load("before the late busy");
    alloc(S, target_limit(1, 0) - 1);
    keep_stuck = 1'b1;
    append("busy stuck on the first bit of memory 1", stuck_fault(0));
    keep_stuck = 1'b0;
    append("first pulse held by a busy that falls late",
           released_fault(HB_FUSE_PGM_TIMEOUT - HB_FUSE_PGM_TIMEOUT / 8));
    check(err_cycles.size() == 0 && pgm_cycles.size() == PULSES_PER_RECORD &&
              pgm_cycles[0] - command_cycle > HB_FUSE_PGM_TIMEOUT / 2, $sformatf(
          "late busy: first pulse %0d cycles after the command, append complete",
          (pgm_cycles.size() > 0) ? pgm_cycles[0] - command_cycle : -1));

    // Read-backs that differ in bit 0 alone, in word 2k and in word 2k+1
    do_reset();
    wait_macro();
    array_blank();
    load("before the bit-0 mismatches");
    alloc(S, target_limit(1, 0) - 1);
    append("weak bit 0 of the payload word", weak_fault(0));
    check(err_cycles.size() == 1 && !fuse_tab_fused[S], "weak bit 0 of word 2k: ERR.FUSE");
    do_reset();
    array_blank();
    load("before the complement mismatch");
    alloc(0, target_limit(0, 0) - 1);
    append("weak bit 0 of the complement word",
           weak_fault($countones(payload_of(0, 0, target_limit(0, 0) - 1))));
    check(err_cycles.size() == 1 && !fuse_tab_fused[0], "weak bit 0 of word 2k+1: ERR.FUSE");

    // Read-back mismatches in each word and in the commit field
    do_reset();
    good_array(1);
    load("before mismatches");
    alloc_some(4);
    append("weak payload bit", weak_fault(2));
    append("weak complement bit", weak_fault(HB_FR_PAYLOAD_W - 2));
    append("weak commit bit", weak_fault(PULSES_PER_RECORD - 1));
    append("append after cut records", NO_FAULT);
    do_reset();
    load("load after cut records");
    check(model_bad == 3, $sformatf("cut records: %0d bad, expected 3", model_bad));

    // A non-blank record behind the first blank one meets the next append
    do_reset();
    good_array(1);
    put_record(2, 32'h0000_0000, 32'h0010_0000);
    load("stray record behind the blank");
    alloc_some(2);
    append("append onto a stray record", NO_FAULT);
    check(err_cycles.size() == 1, "stray record: read-back mismatch");

    // A one-bit payload whose only bit does not blow leaves its record blank, so the record
    // stays free and the next append starts on it again. Memory 1, spare 0, target 0 has
    // payload 1.
    do_reset();
    wait_macro();
    array_blank();
    load("before the one-bit payload");
    alloc(S, 0);
    append("one-bit payload whose bit stays blank", weak_fault(0));
    check(err_cycles.size() == 1 && fuse_status[HB_FS_USED_LSB+:8] == 0 && !fuse_tab_fused[S] &&
          fuse_array[0] == 0 && fuse_array[1] == 0,
          $sformatf("one-bit payload: %0d fuse errors, USED %0d, expected 1, 0 and record 0 blank",
                    err_cycles.size(), fuse_status[HB_FS_USED_LSB+:8]));
    alloc(2 * S, target_limit(2, 0) - 1);
    append("two entries after the blank record", NO_FAULT);
    check(err_cycles.size() == 0 && fuse_status[HB_FS_USED_LSB+:8] == 2 && fuse_tab_fused[S] &&
          fuse_tab_fused[2*S] && fuse_array[0] == 32'd1 &&
          fuse_array[2] == payload_of(2, 0, target_limit(2, 0) - 1),
          $sformatf("one-bit payload: USED %0d, expected 2 with both entries at records 0 and 1",
                    fuse_status[HB_FS_USED_LSB+:8]));
    reload_keeps("one-bit payload: reload");
    check(fuse_status[HB_FS_USED_LSB+:8] == 2 && fuse_status[HB_FS_BAD_LSB+:8] == 0 &&
          fuse_tab_fused[S] && fuse_tab_target[S*TW+:TW] == 0 && fuse_tab_fused[2*S] &&
          int'(fuse_tab_target[2*S*TW+:TW]) == target_limit(2, 0) - 1,
          "one-bit payload: both entries fused after the reload, USED 2, BAD 0");

    // A payload of 0 pulses nothing in word 2k, so its first 1 bit can only show in the
    // read-back of word 2k+1. With all 20 bits of that word blank the record stays free.
    do_reset();
    wait_macro();
    array_blank();
    load("before the zero payload");
    alloc(0, 0);
    append("zero payload whose word 2k+1 stays blank", weak_run(0, HB_FR_PAYLOAD_W));
    check(err_cycles.size() == 1 && fuse_status[HB_FS_USED_LSB+:8] == 0 && !fuse_tab_fused[0] &&
          fuse_array[0] == 0 && fuse_array[1] == 0,
          $sformatf("zero payload: %0d fuse errors, USED %0d, expected 1, 0 and record 0 blank",
                    err_cycles.size(), fuse_status[HB_FS_USED_LSB+:8]));
    append("zero payload again", NO_FAULT);
    check(err_cycles.size() == 0 && fuse_status[HB_FS_USED_LSB+:8] == 1 && fuse_tab_fused[0] &&
          fuse_array[0] == 0 && fuse_array[1] == complement_of(32'd0),
          "zero payload: fused at record 0, USED 1");
    reload_keeps("zero payload: reload");
    check(fuse_status[HB_FS_USED_LSB+:8] == 1 && fuse_status[HB_FS_BAD_LSB+:8] == 0 &&
          fuse_tab_fused[0] && fuse_tab_target[TW-1:0] == 0,
          "zero payload: entry fused after the reload, USED 1, BAD 0");

    // A time-out on the only pulse of a one-bit payload leaves the record free, and the bit
    // blows after the time-out. The next append over it, for another payload, reads back
    // wrong and takes the record, and the append after that goes behind it.
    do_reset();
    wait_macro();
    array_blank();
    load("before the late bit");
    alloc(S, 0);
    append("time-out on a one-bit payload", stuck_fault(0));
    check(err_cycles.size() == 1 && fuse_status[HB_FS_USED_LSB+:8] == 0 && !fuse_tab_fused[S],
          $sformatf("late bit: %0d fuse errors, USED %0d, expected 1 and 0", err_cycles.size(),
                    fuse_status[HB_FS_USED_LSB+:8]));
    wait_macro();
    check(fuse_array[0] == 32'd1 && fuse_array[1] == 0, "late bit: blown after the time-out");
    alloc(0, 1);
    append("append over the late bit", NO_FAULT);
    check(err_cycles.size() == 1 && fuse_status[HB_FS_USED_LSB+:8] == 1 && !fuse_tab_fused[0] &&
          !fuse_tab_fused[S],
          $sformatf("late bit: %0d fuse errors, USED %0d, expected 1 and 1", err_cycles.size(),
                    fuse_status[HB_FS_USED_LSB+:8]));
    append("append behind the late bit", NO_FAULT);
    check(err_cycles.size() == 0 && fuse_status[HB_FS_USED_LSB+:8] == 3 && fuse_tab_fused[0] &&
          fuse_tab_fused[S], "late bit: both entries fused at records 1 and 2, USED 3");
    reload_keeps("late bit: reload");
    check(fuse_status[HB_FS_USED_LSB+:8] == 3 && fuse_status[HB_FS_BAD_LSB+:8] == 1 &&
          model_bad_records.size() == 1 && model_bad_records[0] == 0 && fuse_tab_fused[0] &&
          fuse_tab_fused[S], "late bit: record 0 bad, both entries fused, USED 3");

    // Reset at every bit of an append, then a new load (DR-7)
    for (int cut = 0; cut < PULSES_PER_RECORD; cut++) begin
      automatic bit earlier_ok = 1'b1;
      automatic int target_count;
      automatic int earlier;
      bit before_valid[NE];
      int before_target[NE];
      do_reset();
      good_array($urandom_range(3, 1));
      load($sformatf("cut %0d: before", cut));
      earlier = model_used;
      for (int entry = 0; entry < NE; entry++) begin
        before_valid[entry]  = model_valid[entry];
        before_target[entry] = model_target[entry];
      end
      alloc_some(1);
      target_count = pulse_count + cut + 1;
      @(posedge clk);
      acc_cmd_fuse_append_p <= 1'b1;
      @(posedge clk);
      acc_cmd_fuse_append_p <= 1'b0;
      for (int waited = 0; waited < TIMEOUT && pulse_count < target_count; waited++) begin
        @(posedge clk);
      end
      idle($urandom_range(10, 1));
      check(fuse_busy, $sformatf("cut %0d: reset lands while the bit is blown", cut));
      do_reset();
      wait_macro();
      load($sformatf("cut %0d: load after the reset", cut));
      for (int entry = 0; entry < NE; entry++) begin
        if (before_valid[entry] && (!model_valid[entry] || !model_fused[entry] ||
                                    model_target[entry] != before_target[entry])) begin
          earlier_ok = 1'b0;
        end
      end
      check(earlier_ok && model_used == earlier + 1,
            $sformatf("cut %0d: every earlier record good, the cut record used", cut));
      if (cut < PULSES_PER_RECORD - 1) begin
        check(model_bad == 1 && model_bad_records.size() == 1 && model_bad_records[0] == earlier,
              $sformatf("cut %0d: the cut record is bad", cut));
      end else begin
        check(model_bad == 0, "cut after the last bit: the record is complete");
      end
    end

    // Random rounds of loads, allocations and appends with faults, each checked by a
    // reload against the array
    for (int round = 0; round < 12; round++) begin
      do_reset();
      wait_macro();
      if (round % 2 == 0) good_array($urandom_range(NE / 2, 0));
      else mixed_array($urandom_range(NREC / 2, 0), kinds);
      load($sformatf("round %0d: load", round));
      for (int step = 0; step < 3; step++) begin
        automatic fault_t fault = NO_FAULT;
        automatic string name = $sformatf("round %0d step %0d", round, step);
        alloc_some($urandom_range(3, 0));
        case ($urandom_range(9, 0))
          0: fault = stuck_fault($urandom_range(2 * PULSES_PER_RECORD, 0));
          1: fault = long_fault($urandom_range(2 * PULSES_PER_RECORD, 0),
                                $urandom_range(HB_FUSE_PGM_TIMEOUT + 3, HB_FUSE_PGM_TIMEOUT - 3));
          2, 3: fault = weak_fault($urandom_range(2 * PULSES_PER_RECORD, 0));
          default: fault = NO_FAULT;
        endcase
        append(name, fault);
        if ($urandom_range(2, 0) == 0) window_reads(name, 30);
      end
      reload_keeps($sformatf("round %0d: reload", round));
    end

    // Status busy follows the chain too
    do_reset();
    chain_toggle = 1'b0;
    rchain_busy <= 1'b1;
    idle(2);
    check(fuse_status[HB_FS_BUSY] && !fuse_ctl_busy, "FUSE_STATUS.BUSY with the chain busy");
    rchain_busy <= 1'b0;
    idle(2);
    check(!fuse_status[HB_FS_BUSY], "FUSE_STATUS.BUSY clear with both idle");

    $display("build: %0d memories, %0d spares each, %0d records, %0d program pulses in all", NM, S,
             NREC, pulse_count);
    $display("longest load: %0d cycles from the request to the done pulse", longest_load);
    $display("tb_fuse: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fuse failed");
    $finish;
  end

endmodule

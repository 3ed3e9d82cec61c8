// Unit test of hb_safe with a behavioral scheduler, memory owners and one lane of words

module tb_safe;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int MW = HB_MISR_W;
  localparam logic [MW-1:0] POLY = HB_MISR_POLY;

  typedef logic [NM-1:0] mask_t;
  typedef logic [MW-1:0] word_t;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [31:0] acc_safe_ctrl;
  logic [31:0] acc_safe_period;
  mask_t acc_safe_mask;
  logic [15:0] acc_safe_gnt_to;
  logic sched_ready;
  logic sched_safe_grant_p;
  mask_t sched_req;
  logic seq_done_p;
  mask_t own_gnt;
  mask_t lane_window;
  mask_t lane_sig_valid;
  logic [HB_DW_SUM-1:0] lane_sig_data;
  mask_t lane_restore_done_p;
  logic safe_claim;
  mask_t safe_lane_act;
  logic safe_seq_start_p;
  logic safe_seq_abort;
  logic safe_check_p;
  logic safe_restore_p;
  word_t safe_check_mask;
  mask_t safe_req;
  mask_t own_intact;
  logic safe_err_safe_p;
  logic safe_err_gnt_p;
  mask_t safe_failed_set;
  mask_t safe_skipped_set;
  logic [31:0] safe_status;

  hb_safe dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .sched_ready(sched_ready),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_req(sched_req),
      .seq_done_p(seq_done_p),
      .own_gnt(own_gnt),
      .lane_window(lane_window),
      .lane_sig_valid(lane_sig_valid),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .safe_seq_start_p(safe_seq_start_p),
      .safe_seq_abort(safe_seq_abort),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask),
      .safe_req(safe_req),
      .own_intact(own_intact),
      .safe_err_safe_p(safe_err_safe_p),
      .safe_err_gnt_p(safe_err_gnt_p),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .safe_status(safe_status)
  );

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
  function automatic int depth_of(input int index);
    return int'(HB_MEM_DEPTH[16*index+:16]);
  endfunction

  function automatic int width_of(input int index);
    return int'(HB_MEM_WIDTH[16*index+:16]);
  endfunction

  function automatic int doff_of(input int index);
    return int'(HB_MEM_DOFF[16*index+:16]);
  endfunction

  function automatic word_t width_mask(input int index);
    return ~({MW{1'b1}} << width_of(index));
  endfunction

  // Signature updates as the specification writes them
  function automatic word_t sig_forward(input word_t s, input word_t x);
    return {s[MW-2:0], 1'b0} ^ (s[MW-1] ? POLY : '0) ^ x;
  endfunction

  function automatic word_t sig_inverse(input word_t s, input word_t x);
    word_t t;
    word_t u;
    t = s ^ x;
    u = t ^ (t[0] ? POLY : '0);
    return {t[0], u[MW-1:1]};
  endfunction

  // SAFE_STATUS fields
  function automatic int status_last();
    return int'(safe_status[4:0]);
  endfunction

  function automatic int status_code();
    return int'(safe_status[11:8]);
  endfunction

  function automatic bit status_active();
    return safe_status[16];
  endfunction

  function automatic int status_amem();
    return int'(safe_status[28:24]);
  endfunction

  // Scheduler: grants a claim when no other client holds the engine
  logic engine_safe;
  logic engine_other;

  assign sched_safe_grant_p = safe_claim && sched_ready && !engine_safe && !engine_other;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) engine_safe <= 1'b0;
    else if (sched_safe_grant_p) engine_safe <= 1'b1;
    else if (!safe_claim) engine_safe <= 1'b0;
  end

  // Memory owners and window flags, as the specification gives the protocol
  mask_t window_q;
  mask_t hold_gnt;
  mask_t never_gnt;
  int gnt_delay;
  int gnt_wait[NM];
  int drop_at;
  int drop_index;
  int window_cycles;
  bit drop_armed;
  bit drop_done;
  int resets;

  assign lane_window = window_q & (safe_req | sched_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      own_gnt  <= '0;
      for (int index = 0; index < NM; index++) gnt_wait[index] <= 0;
      window_cycles <= 0;
      drop_done <= 1'b0;
    end else begin
      window_q <= (safe_req | sched_req) & (window_q | own_gnt);
      if (|lane_window) window_cycles <= window_cycles + 1;
      else window_cycles <= 0;
      for (int index = 0; index < NM; index++) begin
        if (hold_gnt[index]) begin
          own_gnt[index] <= 1'b1;
        end else if (!safe_req[index]) begin
          own_gnt[index]  <= 1'b0;
          gnt_wait[index] <= 0;
          if (index == drop_index) drop_done <= 1'b0;
        end else if (!own_gnt[index] && !never_gnt[index] && !(drop_done && index == drop_index)) begin
          if (gnt_wait[index] >= gnt_delay) own_gnt[index] <= 1'b1;
          gnt_wait[index] <= gnt_wait[index] + 1;
        end
        if (drop_armed && index == drop_index && lane_window[index] && window_cycles >= drop_at) begin
          own_gnt[index] <= 1'b0;
          drop_done <= 1'b1;
        end
      end
    end
  end

  // Lane of words. It answers the self-check and the march with the words a lane would
  // send: read data zero-extended, the check's compare bits, element by element.
  word_t mem_data[];
  bit mem_comp[];
  int lane_mem;
  int cmp_flip;
  int fault_elem;
  int fault_addr;
  int fault_bit;
  int words_sent[6];
  int elem_cut;
  int cut_position;
  int restore_count;
  bit cut;
  word_t sent_words[6][$];

  // A word stays on the lane until the next word or lane_idle replaces it. Each signal gets
  // one assignment per edge, because Verilator 5.052 commits two non-blocking assignments
  // that tasks make to one signal in the same time step in the wrong order, so a word sent
  // right after another one was dropped.
  task automatic send_word(input int index, input word_t word);
    logic [HB_DW_SUM-1:0] data;
    data = '0;
    for (int bit_index = 0; bit_index < width_of(index); bit_index++) begin
      data[doff_of(index)+bit_index] = word[bit_index];
    end
    lane_sig_valid <= mask_t'(1) << index;
    lane_sig_data  <= data;
    @(posedge clk);
  endtask

  task automatic lane_idle();
    lane_sig_valid <= '0;
    lane_sig_data  <= '0;
  endtask

  task automatic run_check(input int index);
    word_t first;
    repeat (6) @(posedge clk);
    first = mem_data[0];
    send_word(index, first);
    // The comparator sees the same word against first ^ 2^b, so it reports the check bit
    send_word(index, safe_check_mask & width_mask(index
              ) ^ (cmp_flip >= 0 ? word_t'(1) << cmp_flip : '0));
    lane_idle();
  endtask

  task automatic run_march(input int index);
    int n;
    int address;
    int reset_mark;
    word_t word;
    n = depth_of(index);
    reset_mark = resets;
    cut = 1'b0;
    repeat (8) @(posedge clk);
    for (int elem = 0; elem < 6 && !cut; elem++) begin
      words_sent[elem] = 0;
      sent_words[elem].delete();
      for (int step = 0; step < n; step++) begin
        if (resets != reset_mark) begin
          lane_idle();
          return;
        end
        if (safe_seq_abort) begin
          lane_idle();
          cut = 1'b1;
          elem_cut = elem;
          cut_position = step;
          break;
        end
        address = (elem == 3 || elem == 4) ? n - 1 - step : step;
        if (elem == fault_elem && address == fault_addr) begin
          mem_data[address][fault_bit] = ~mem_data[address][fault_bit];
        end
        word = mem_data[address];
        sent_words[elem].push_back(word);
        send_word(index, word);
        words_sent[elem]++;
        if (elem >= 1 && elem <= 4) begin
          lane_idle();
          mem_data[address] = ~mem_data[address] & width_mask(index);
          mem_comp[address] = ~mem_comp[address];
          @(posedge clk);
        end
      end
      lane_idle();
      if (!cut) repeat (5) @(posedge clk);
    end
    repeat (4) @(posedge clk);
    seq_done_p <= 1'b1;
    @(posedge clk);
    seq_done_p <= 1'b0;
  endtask

  task automatic run_restore(input int index);
    restore_count = 0;
    for (int address = 0; address < depth_of(index); address++) begin
      if (mem_comp[address]) begin
        mem_data[address] = ~mem_data[address] & width_mask(index);
        mem_comp[address] = 1'b0;
        restore_count++;
      end
    end
    repeat (2 * restore_count + 10) @(posedge clk);
    lane_restore_done_p <= mask_t'(1) << index;
    @(posedge clk);
    lane_restore_done_p <= '0;
  endtask

  initial begin
    lane_sig_valid = '0;
    lane_sig_data = '0;
    lane_restore_done_p = '0;
    seq_done_p = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
      end else if (safe_check_p) begin
        check(safe_lane_act == (mask_t'(1) << lane_mem), "check on the claimed memory");
        run_check(lane_mem);
      end else if (safe_seq_start_p) begin
        check(safe_lane_act == (mask_t'(1) << lane_mem), "march on the claimed memory");
        run_march(lane_mem);
      end else if (safe_restore_p) begin
        run_restore(lane_mem);
      end
    end
  end

  // Event counters
  word_t original[];
  int safe_base;
  int gnt_base;
  int err_safe_count;
  int err_gnt_count;
  mask_t failed_seen;
  mask_t skipped_seen;
  int claim_cycle;
  int skip_cycle;
  int req_rise_cycle;
  int req_fall_cycle;
  int cycle;
  int claims;
  int gnt_low_cycle;
  int starts_unowned;
  int req_over_gnt;
  int access_outside;
  mask_t req_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      req_prev <= '0;
    end else begin
      cycle <= cycle + 1;
      req_prev <= safe_req;
      if (safe_err_safe_p) begin
        err_safe_count <= err_safe_count + 1;
      end
      if (safe_err_gnt_p) err_gnt_count <= err_gnt_count + 1;
      failed_seen  <= failed_seen | safe_failed_set;
      skipped_seen <= skipped_seen | safe_skipped_set;
      if (safe_skipped_set != '0) skip_cycle <= cycle;
      if (sched_safe_grant_p) begin
        claim_cycle <= cycle;
        claims <= claims + 1;
      end
      if ((safe_req & ~req_prev) != '0) req_rise_cycle <= cycle;
      if ((req_prev & ~safe_req) != '0) req_fall_cycle <= cycle;
      if ((safe_req & ~req_prev & own_gnt) != '0) req_over_gnt <= req_over_gnt + 1;
      if ((safe_seq_start_p || safe_check_p || safe_restore_p) && !engine_safe) begin
        starts_unowned <= starts_unowned + 1;
      end
      if ((safe_seq_start_p || safe_check_p) && ((safe_lane_act & ~lane_window) != '0)) begin
        access_outside <= access_outside + 1;
      end
    end
  end

  // Expected alarms of one finished march over the words sent, by the signature rules
  function automatic int expected_mismatches(input int last_elem);
    word_t predict;
    word_t s;
    int count;
    predict = '0;
    for (int k = 0; k < sent_words[0].size(); k++) predict = sig_forward(predict, sent_words[0][k]);
    count = 0;
    for (int elem = 1; elem <= last_elem; elem++) begin
      bit inverse;
      bit inverted;
      inverse = (elem == 3 || elem == 4);
      inverted = (elem == 2 || elem == 4);
      s = inverse ? predict : '0;
      for (int k = 0; k < sent_words[elem].size(); k++) begin
        word_t x;
        x = sent_words[elem][k] ^ (inverted ? width_mask(lane_mem) : '0);
        s = inverse ? sig_inverse(s, x) : sig_forward(s, x);
      end
      if (s != (inverse ? word_t'(0) : predict)) count++;
    end
    return count;
  endfunction

  // Counters are sampled away from the clock edge, where the monitor updates them
  task automatic clear_seen();
    @(negedge clk);
    safe_base = err_safe_count;
    gnt_base = err_gnt_count;
    failed_seen = '0;
    skipped_seen = '0;
    @(posedge clk);
  endtask

  task automatic do_reset();
    resets++;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_claim(input int limit, output bit timed_out);
    int waited;
    waited = 0;
    while (!sched_safe_grant_p && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    timed_out = !sched_safe_grant_p;
    @(posedge clk);
  endtask

  task automatic wait_free(input int limit, output bit timed_out);
    int waited;
    waited = 0;
    while (safe_claim && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    timed_out = safe_claim;
  endtask

  task automatic fill_memory(input int index);
    mem_data = new[depth_of(index)];
    mem_comp = new[depth_of(index)];
    for (int address = 0; address < depth_of(index); address++) begin
      mem_data[address] = {$urandom, $urandom, $urandom} & width_mask(index);
      mem_comp[address] = 1'b0;
    end
  endtask

  // One test on one memory, from the claim to the free engine
  task automatic run_test(input int index, input string name);
    bit timed_out;
    lane_mem = index;
    fill_memory(index);
    original = new[depth_of(index)];
    foreach (mem_data[k]) original[k] = mem_data[k];
    clear_seen();
    acc_safe_mask <= mask_t'(1) << index;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    wait_claim(2000, timed_out);
    check(!timed_out, {name, ": claimed"});
    check(status_last() == index && status_active(), {name, ": LAST and ACTIVE at the claim"});
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    wait_free(20 * depth_of(index) + 2000, timed_out);
    check(!timed_out && !status_active(), {name, ": engine freed"});
    check(safe_req == '0, {name, ": request down"});
    idle(2);
  endtask

  task automatic check_result(input int index, input string name, input int expect_alarms,
                              input int expect_code);
    check(err_safe_count - safe_base == expect_alarms, $sformatf(
          "%s: %0d alarms, expected %0d", name, err_safe_count - safe_base, expect_alarms));
    if (expect_alarms > 0) begin
      check(status_code() == expect_code && status_amem() == index, $sformatf(
            "%s: CODE %0d AMEM %0d", name, status_code(), status_amem()));
      check(failed_seen == (mask_t'(1) << index), {name, ": SAFE_FAILED of the memory"});
    end else begin
      check(failed_seen == '0, $sformatf("%s: no SAFE_FAILED (%b)", name, failed_seen));
    end
    check(own_intact[index] == (expect_alarms == 0), {name, ": own_intact"});
    check(skipped_seen == '0 && err_gnt_count == gnt_base, $sformatf(
          "%s: not skipped (%b, %0d)", name, skipped_seen, err_gnt_count - gnt_base));
    if (fault_elem < 0) begin
      for (int address = 0; address < depth_of(index); address++) begin
        if (mem_data[address] != original[address]) begin
          check(1'b0, $sformatf("%s: word %0d changed", name, address));
          break;
        end
      end
    end
  endtask

  task automatic one_test(input int index, input string name, input int expect_alarms,
                          input int expect_code);
    run_test(index, name);
    check_result(index, name, expect_alarms, expect_code);
  endtask

  int order[$];
  int expected_order[$];
  int next_expected;
  bit timed_out;
  mask_t mask;
  int last;
  int small_mem;
  int large_mem;
  int period;
  int due_cycle;
  int mismatches;

  initial begin
    rst_n = 1'b1;
    acc_safe_ctrl = 32'd0;
    acc_safe_period = 32'd200;
    acc_safe_mask = '0;
    acc_safe_gnt_to = 16'd100;
    sched_ready = 1'b1;
    sched_req = '0;
    engine_other = 1'b0;
    hold_gnt = '0;
    never_gnt = '0;
    gnt_delay = 2;
    drop_armed = 1'b0;
    drop_at = 0;
    drop_index = 0;
    cmp_flip = -1;
    fault_elem = -1;
    fault_addr = 0;
    fault_bit = 0;
    err_safe_count = 0;
    resets = 0;
    err_gnt_count = 0;
    claims = 0;
    starts_unowned = 0;
    req_over_gnt = 0;
    access_outside = 0;
    failed_seen = '0;
    skipped_seen = '0;
    do_reset();

    // Smallest memory of the build for the long runs
    small_mem = 0;
    large_mem = 0;
    for (int index = 0; index < NM; index++) begin
      if (depth_of(index) < depth_of(small_mem)) small_mem = index;
      if (depth_of(index) > depth_of(large_mem)) large_mem = index;
    end

    // Reset values
    check(safe_status == 32'd0 && !safe_claim && safe_req == '0 && own_intact == '0,
          "reset values");

    // Period: with SAFE_PERIOD P the first test is due P cycles after EN is set
    period = 37;
    acc_safe_period <= period;
    acc_safe_mask   <= mask_t'(1) << small_mem;
    lane_mem = small_mem;
    fill_memory(small_mem);
    engine_other <= 1'b1;
    @(posedge clk);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    // The loop below sees the claim one cycle after it rises
    due_cycle = cycle + period;
    while (!safe_claim && cycle < due_cycle + 10) @(posedge clk);
    check(safe_claim && cycle == due_cycle + 1, $sformatf(
          "claim raised %0d cycles after EN with SAFE_PERIOD %0d",
          cycle - 1 - due_cycle + period,
          period
          ));

    // The claim waits while another client holds the engine, and EN low drops it
    idle(3 * period);
    check(safe_claim && claims == 0 && !status_active(), "claim waits for the engine");
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    idle(3);
    check(!safe_claim && claims == 0, "clearing EN drops the due test");
    engine_other <= 1'b0;
    idle(3 * period);
    check(claims == 0, "no test while EN is clear");

    // SAFE_PERIOD zero never makes a test due, nor does SAFE_MASK zero
    acc_safe_period <= 32'd0;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    idle(300);
    check(claims == 0, "no test with SAFE_PERIOD zero");
    acc_safe_period <= 32'd20;
    acc_safe_mask   <= '0;
    idle(100);
    check(claims == 0 && !safe_claim, "no test with SAFE_MASK zero");
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    idle(2);

    // A period past 16 bits whose low half is all ones
    period = 32'h1_FFFF;
    acc_safe_period <= period;
    acc_safe_mask <= mask_t'(1) << small_mem;
    engine_other <= 1'b1;
    @(posedge clk);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    due_cycle = cycle + period;
    while (!safe_claim && cycle < due_cycle + 10) @(posedge clk);
    check(safe_claim && cycle == due_cycle + 1, $sformatf(
          "claim raised %0d cycles after EN with SAFE_PERIOD %0d",
          cycle - 1 - due_cycle + period,
          period
          ));
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    idle(3);
    engine_other <= 1'b0;
    idle(2);
    check(claims == 0 && !safe_claim, "the long period leaves no test behind");

    // Next memory in turn, from the lowest index of the mask after reset
    gnt_delay = 1;
    mask = '0;
    while ($countones(mask) < 3) mask[$urandom_range(NM-1, 0)] = 1'b1;
    for (int index = 0; index < NM; index++) if (mask[index]) expected_order.push_back(index);
    for (int index = 0; index < NM; index++) if (mask[index]) expected_order.push_back(index);
    for (int turn = 0; turn < expected_order.size(); turn++) begin
      int index;
      index = expected_order[turn];
      lane_mem = index;
      fill_memory(index);
      acc_safe_mask <= mask;
      acc_safe_period <= 32'd50;
      acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
      wait_claim(200, timed_out);
      acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
      order.push_back(status_last());
      wait_free(20 * depth_of(index) + 2000, timed_out);
      check(!timed_out, $sformatf("turn %0d ends", turn));
    end
    check(order == expected_order, $sformatf(
          "memories in turn %p, expected %p", order, expected_order));
    check(err_safe_count == 0 && err_gnt_count == 0, "clean turns raise nothing");

    // A period that ends while a test is under way is lost
    claims   = 0;
    lane_mem = large_mem;
    fill_memory(large_mem);
    acc_safe_mask <= mask_t'(1) << large_mem;
    acc_safe_period <= 32'd40;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    wait_claim(200, timed_out);
    wait_free(20 * depth_of(large_mem) + 2000, timed_out);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    check(claims == 1, "periods during the test are lost");
    idle(60);
    check(claims == 1 && !safe_claim, "no test queued behind the one under way");

    // Clean tests with and without the self-check, at several check bits
    acc_safe_period <= 32'd30;
    acc_safe_ctrl[HB_SAFE_CTRL_SELFCHECK] <= 1'b0;
    one_test(small_mem, "clean test, no self-check", 0, 0);
    acc_safe_ctrl[HB_SAFE_CTRL_SELFCHECK] <= 1'b1;
    acc_safe_ctrl[14:8] <= 7'd3;
    one_test(small_mem, "clean test with the self-check", 0, 0);
    check(safe_check_mask == word_t'(1) << 3, "self-check bit 3");
    acc_safe_ctrl[14:8] <= 7'd100;
    one_test(small_mem, "check bit above the width", 0, 0);
    check(safe_check_mask == word_t'(1), "a check bit above the width checks bit 0");
    acc_safe_ctrl[14:8] <= 7'(width_of(large_mem) - 1);
    one_test(large_mem, "largest memory, top bit", 0, 0);
    check(safe_check_mask == word_t'(1) << (width_of(large_mem) - 1), "top check bit");

    // Comparator self-check: a comparator that reports another bit fails with code 2
    acc_safe_ctrl[14:8] <= 7'd1;
    cmp_flip = 0;
    one_test(small_mem, "comparator reports a wrong bit", 1, HB_ALARM_CMP_CHECK);
    cmp_flip = 1;
    one_test(small_mem, "comparator reports no bit", 1, HB_ALARM_CMP_CHECK);
    cmp_flip = -1;

    // Signature self-check with the comparator's result forced to equal
    fork
      begin
        wait (safe_check_p);
        repeat (12) @(posedge clk);
        force dut.check_sig_equal_q = 1'b1;
        repeat (4) @(posedge clk);
        release dut.check_sig_equal_q;
      end
      one_test(small_mem, "signature comparator forced to match", 1, HB_ALARM_SIG_CHECK);
    join

    // A fault that appears in the owner's data during the march gives a signature
    // mismatch at every compare that the rules predict from the words read
    acc_safe_ctrl[HB_SAFE_CTRL_SELFCHECK] <= 1'b0;
    for (int elem = 1; elem <= 5; elem++) begin
      string name;
      name = $sformatf("fault before its read in element %0d", elem);
      fault_elem = elem;
      fault_addr = $urandom_range(depth_of(small_mem) - 1, 0);
      fault_bit = $urandom_range(width_of(small_mem) - 1, 0);
      run_test(small_mem, name);
      mismatches = expected_mismatches(5);
      check(mismatches == 6 - elem, $sformatf("%s: %0d mismatching elements", name, mismatches));
      check_result(small_mem, name, mismatches, HB_ALARM_SIGNATURE);
    end
    fault_elem = -1;

    // Grant timeout: the request falls between SAFE_GNT_TO and SAFE_GNT_TO + 4 cycles after
    // it rose, with own_intact high and the memory skipped
    never_gnt  = mask_t'(1) << small_mem;
    acc_safe_gnt_to <= 16'd57;
    lane_mem = small_mem;
    fill_memory(small_mem);
    clear_seen();
    acc_safe_mask <= mask_t'(1) << small_mem;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    wait_claim(200, timed_out);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    wait_free(500, timed_out);
    check(!timed_out, "timeout: engine freed");
    idle(2);
    check(req_fall_cycle - req_rise_cycle >= 57 && req_fall_cycle - req_rise_cycle <= 61, $sformatf(
          "timeout: request up for %0d cycles", req_fall_cycle - req_rise_cycle));
    idle(2);
    check(skipped_seen == (mask_t'(1) << small_mem) && err_gnt_count - gnt_base == 1,
          "timeout: SAFE_SKIPPED and ERR.GNT");
    check(own_intact[small_mem] && err_safe_count == safe_base, "timeout: intact, no alarm");
    never_gnt = '0;

    // A grant left high holds the request back, and the test runs once it falls
    hold_gnt  = mask_t'(1) << small_mem;
    acc_safe_gnt_to <= 16'd1000;
    idle(3);
    fork
      begin
        // A wait on a function call never wakes under Verilator, so the loop samples ACTIVE
        while (!status_active()) @(posedge clk);
        idle(40);
        check(safe_req == '0, "stale grant: no request while the grant is high");
        hold_gnt = '0;
      end
      one_test(small_mem, "stale grant, then a clean test", 0, 0);
    join

    // A grant that never falls skips the memory without a request
    hold_gnt = mask_t'(1) << small_mem;
    acc_safe_gnt_to <= 16'd30;
    idle(3);
    clear_seen();
    acc_safe_mask <= mask_t'(1) << small_mem;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    wait_claim(200, timed_out);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    wait_free(200, timed_out);
    idle(2);
    check(!timed_out && skipped_seen == (mask_t'(1) << small_mem) && err_gnt_count - gnt_base == 1,
          "grant stuck high: skipped after SAFE_GNT_TO");
    check(skip_cycle - claim_cycle >= 30 && skip_cycle - claim_cycle <= 34, $sformatf(
          "grant stuck high: skipped %0d cycles after the claim", skip_cycle - claim_cycle));
    hold_gnt = '0;
    acc_safe_gnt_to <= 16'd1000;
    idle(4);

    // Early release: the sequencer is stopped, the lane restores, and the request falls
    // with own_intact high
    for (int trial = 0; trial < 8; trial++) begin
      string name;
      int n;
      n = depth_of(small_mem);
      acc_safe_ctrl[HB_SAFE_CTRL_SELFCHECK] <= trial[0];
      drop_armed = 1'b1;
      drop_index = small_mem;
      drop_at = (trial == 0) ? 0 : (trial == 1) ? 3 : $urandom_range(11 * n, 20);
      name = $sformatf("release %0d cycles into the window", drop_at);
      run_test(small_mem, name);
      check_result(small_mem, name, 0, 0);
      drop_armed = 1'b0;
      idle(4);
    end

    // A mismatch before the release keeps own_intact low
    fault_elem = 1;
    fault_addr = 0;
    fault_bit = 0;
    drop_armed = 1'b1;
    drop_index = small_mem;
    drop_at = 9 * depth_of(small_mem);
    run_test(small_mem, "release after a mismatch");
    mismatches = expected_mismatches(elem_cut - 1);
    check(elem_cut >= 3 && mismatches == elem_cut - 1, $sformatf(
          "release after a mismatch: cut in element %0d", elem_cut));
    check(err_safe_count - safe_base == mismatches && !own_intact[small_mem],
          "release after a mismatch: alarms before the release, own_intact low");
    drop_armed = 1'b0;
    fault_elem = -1;
    idle(4);

    // A reset of the BIST domain inside a window drops the request with own_intact low
    one_test(small_mem, "clean test before the reset", 0, 0);
    check(own_intact[small_mem], "intact before the reset");
    acc_safe_mask <= mask_t'(1) << large_mem;
    lane_mem = large_mem;
    fill_memory(large_mem);
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b1;
    wait_claim(200, timed_out);
    wait (lane_window != '0);
    idle(50);
    resets++;
    rst_n <= 1'b0;
    @(posedge clk);
    check(safe_req == '0 && own_intact == '0 && !safe_claim, "reset in a window");
    rst_n <= 1'b1;
    acc_safe_ctrl[HB_SAFE_CTRL_EN] <= 1'b0;
    idle(10);

    // A manufacturing window never preserves the contents
    one_test(small_mem, "clean test before a manufacturing window", 0, 0);
    sched_req <= mask_t'(1) << small_mem;
    idle(3);
    sched_req <= '0;
    idle(1);
    check(!own_intact[small_mem], "manufacturing window clears own_intact");

    // Protocol counts over the whole test
    check(starts_unowned == 0, "commands only while the in-field client holds the engine");
    check(req_over_gnt == 0, "no request rises over a high grant");
    check(access_outside == 0, "self-check and march only inside the window");

    $display("tb_safe: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_safe failed");
    $finish;
  end

endmodule

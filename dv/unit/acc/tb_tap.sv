// Unit test of the TAP side of hb_acc
module tb_tap;
  localparam string TB_NAME = "tb_tap";

  `include "tb_acc_env.svh"

  logic [127:0] pattern;
  logic [127:0] data_out;
  logic [  3:0] ir_captured;
  logic [ 43:0] captured;

  // Expected DR length and captured value of every instruction code
  task automatic check_dr(input logic [3:0] code, input string what);
    int length;
    logic [43:0] capture_value;
    bit shifted_ok;
    length = (code == IR_IDCODE) ? 32 : (code == IR_REGACC) ? 44 : 1;
    capture_value = (code == IR_IDCODE) ? 44'(IDCODE_VALUE) : 44'd0;
    pattern = {rnd(), rnd(), rnd(), rnd()};
    pattern[95] = 1'b0;
    tap_scan(1'b0, 96, pattern, data_out);
    tck_step(1'b0);
    if (code == IR_IDCODE) check(data_out[31:0] == IDCODE_VALUE, {what, ": IDCODE captured"});
    else if (code != IR_REGACC) check(data_out[0] == 1'b0, {what, ": bypass captures 0"});
    else check(data_out[43:37] == 7'd0, {what, ": REGACC capture zero above NOT_READY"});
    shifted_ok = 1'b1;
    for (int i = 0; i + length < 96; i++) if (data_out[i+length] !== pattern[i]) shifted_ok = 1'b0;
    check(shifted_ok, $sformatf("%s: code %b delays TDI by %0d", what, code, length));
    if (code == IR_IDCODE) check(capture_value[31:0] == data_out[31:0], {what, ": IDCODE"});
  endtask

  task automatic test_ir_and_idcode();
    // TRST selects IDCODE
    tap_trst();
    tap_ir(IR_BYPASS, ir_captured);
    check(ir_captured == 4'b0101, $sformatf("IR captures 0101, got %b", ir_captured));
    tap_trst();
    check_dr(IR_IDCODE, "IDCODE after TRST");

    // Five TMS-high cycles select IDCODE again
    tap_ir(IR_BYPASS, ir_captured);
    check(ir_captured == 4'b0101, "IR capture with BYPASS loaded");
    check_dr(IR_BYPASS, "BYPASS");
    tap_tms_reset();
    check_dr(IR_IDCODE, "IDCODE after Test-Logic-Reset");
    tap_ir(IR_REGACC, ir_captured);
    tap_tms_reset();
    tap_to_idle();
    check_dr(IR_IDCODE, "IDCODE after Test-Logic-Reset from REGACC");

    // Every code, the unassigned ones acting as BYPASS
    for (int code = 0; code < 16; code++) begin
      tap_ir(4'(code), ir_captured);
      check(ir_captured == 4'b0101, "IR capture");
      check_dr(4'(code), $sformatf("instruction %b", 4'(code)));
    end

    // Pause states keep the shifted bits
    tap_ir(IR_IDCODE, ir_captured);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    begin
      bit out_bit;
      logic [31:0] value;
      for (int i = 0; i < 32; i++) begin
        tck_cycle(i == 9 || i == 31, 1'b0, out_bit);
        value[i] = out_bit;
        if (i == 9) begin
          tck_step(1'b0);
          tck_step(1'b0);
          tck_step(1'b1);
          tck_step(1'b0);
          check(tap_state == S_SHIFT_DR, "back in Shift-DR after Pause-DR");
        end
      end
      tck_step(1'b1);
      tck_step(1'b0);
      check(value == IDCODE_VALUE, "IDCODE through Pause-DR");
    end
  endtask

  // Register access with DONE polling
  task automatic test_regacc();
    tap_ir(IR_REGACC, ir_captured);
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 0, captured);
    check(captured[36:32] == 5'b00000, $sformatf("status after reset %b", captured[36:32]));
    for (int idle = 0; idle <= RA_MIN_IDLE; idle += RA_MIN_IDLE) begin
      tap_checked(1'b0, A_ID, 32'd0, idle, "ID");
      tap_checked(1'b0, A_BUILD, 32'd0, idle, "BUILD");
      tap_checked(1'b1, A_SCRATCH, 32'hA5A5_0F0F, idle, "SCRATCH write");
      tap_checked(1'b0, A_SCRATCH, 32'd0, idle, "SCRATCH read");
      tap_checked(1'b1, A_BUDGET, 32'h0000_1234, idle, "BUDGET write");
      tap_checked(1'b0, A_BUDGET, 32'd0, idle, "BUDGET read");
      tap_checked(1'b1, A_STATUS, 32'h1, idle, "read-only write gives ERROR");
      tap_checked(1'b0, 12'h04C, 32'd0, idle, "unmapped read gives ERROR");
      tap_checked(1'b1, A_PARAM + 12'd12, 32'h0000_0077, idle, "PARAM write");
      tap_checked(1'b0, A_PARAM + 12'd12, 32'd0, idle, "PARAM read");
      tap_checked(1'b0, A_LOG + 12'd36, 32'd0, idle, "LOG read");
      tap_checked(1'b0, A_REPAIR + 12'd20, 32'd0, idle, "REPAIR read");
      randomize_inputs();
      tap_checked(1'b0, A_MEM_STAT + 12'(4 * (NMEM - 1)), 32'd0, idle, "MEM_STAT read");
      tap_checked(1'b0, A_STATUS, 32'd0, idle, "STATUS read");
    end
    check_outputs("after TAP writes");

    // Write while busy and a refused START report ERROR
    sched_busy = 1'b1;
    tap_checked(1'b1, A_RUN_CFG, 32'h1, RA_MIN_IDLE, "RUN_CFG while busy");
    tap_checked(1'b1, A_CMD, 32'h1, RA_MIN_IDLE, "START while busy");
    sched_busy = 1'b0;
    tap_checked(1'b0, A_RUN_CFG, 32'd0, RA_MIN_IDLE, "RUN_CFG unchanged");
  endtask

  // Reads with the minimum idle count while APB traffic competes
  bit background_run;

  task automatic apb_background();
    while (background_run) begin
      case (rnd_range(
          0, 2
      ))
        0: apb_read(A_ID, "background");
        1: apb_read(A_MEM_STAT + 12'(4 * rnd_range(0, NMEM - 1)), "background");
        default: apb_read(A_BUILD, "background");
      endcase
      repeat (rnd_range(0, 2)) @(posedge pclk);
    end
  endtask

  task automatic test_min_idle();
    background_run = 1'b1;
    fork
      apb_background();
      begin
        for (int i = 0; i < 120; i++) begin
          // Shift the TCK phase against the BIST clock from one access to the next
          wait_tenths(rnd_range(0, 125));
          if (i % 3 == 0)
            tap_checked(1'b1, A_SCRATCH, rnd(), RA_MIN_IDLE, "write with APB traffic");
          else
            tap_checked(1'b0, (i % 3 == 1) ? A_SCRATCH : A_WDOG, 32'd0, RA_MIN_IDLE,
                        "read with APB traffic");
        end
        background_run = 1'b0;
      end
    join
  endtask

  // REFUSED: an update with GO while the access cannot finish
  task automatic test_refused();
    logic [31:0] rdata;
    bit err;
    int polls;
    m_scratch = 32'h0000_5555;
    tap_access(1'b1, A_SCRATCH, 32'h0000_5555, RA_MIN_IDLE, rdata, err, polls);
    #3ns;
    clk_run = 1'b0;
    regacc_scan(1'b1, 1'b1, A_SCRATCH, 32'h1234_0001, 2, captured);
    check(captured[32] && !captured[33] && !captured[34], "DONE before the held access");
    regacc_scan(1'b1, 1'b1, A_SCRATCH, 32'hBAD0_BAD0, 2, captured);
    check(!captured[32] && captured[33], "BUSY while the BIST clock is held");
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(captured[33] && captured[34], "REFUSED after an update with GO while busy");
    clk_run = 1'b1;
    tap_idle(8);
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(captured[32] && !captured[33] && captured[34] && !captured[35], $sformatf(
          "held access completes and REFUSED stays, status %b", captured[36:32]));
    m_scratch = 32'h1234_0001;
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "refused write had no effect");
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(!captured[34], "the next access clears REFUSED");
  endtask

  // An access that waits for the acknowledge of the one before it keeps its own address and
  // data through a refused update. TCK stands still while the BIST clock serves the first
  // access, and the BIST clock stops before its acknowledge can fall.
  task automatic test_waiting_access();
    logic [31:0] first_value;
    logic [31:0] second_value;
    logic [31:0] third_value;
    int polls;
    first_value = rnd();
    second_value = ~first_value;
    third_value = ~m_budget;

    clk_run = 1'b0;
    regacc_scan(1'b1, 1'b1, A_SCRATCH, first_value, 2, captured);
    clk_run = 1'b1;
    repeat (40) @(posedge clk);
    #3ns;
    clk_run = 1'b0;
    polls   = 0;
    do begin
      regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
      polls++;
    end while (!captured[32] && polls < 4);
    check(captured[32] && !captured[35], $sformatf(
          "first access done with the BIST clock stopped, status %b", captured[36:32]));
    m_scratch = first_value;

    // The second GO waits for the acknowledge, the third one is refused
    regacc_scan(1'b1, 1'b1, A_SCRATCH, second_value, 2, captured);
    check(captured[32] && !captured[33], "DONE before the waiting access");
    regacc_scan(1'b1, 1'b1, A_BUDGET, third_value, 2, captured);
    check(!captured[32] && captured[33], $sformatf(
          "BUSY while the access waits for the acknowledge, status %b", captured[36:32]));
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(captured[33] && captured[34], $sformatf(
          "REFUSED after a GO behind the waiting access, status %b", captured[36:32]));

    clk_run = 1'b1;
    tap_idle(8);
    polls = 0;
    do begin
      regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
      polls++;
    end while (!captured[32] && polls < 8);
    check(captured[32] && !captured[35] && captured[34], $sformatf(
          "waiting access completes and REFUSED stays, status %b", captured[36:32]));
    m_scratch = second_value;
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "waiting access wrote its own data");
    tap_checked(1'b0, A_BUDGET, 32'd0, RA_MIN_IDLE, "refused access wrote nothing");
  endtask

  // NOT_READY while the BIST domain is in reset
  task automatic test_not_ready();
    logic [31:0] rdata;
    bit err;
    int polls;
    rst_n = 1'b0;
    tap_idle(4);
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(captured[36], "NOT_READY while rst_n is low");
    tap_access(1'b0, A_ID, 32'd0, 2, rdata, err, polls);
    check(err && rdata == 32'd0, "access in BIST reset completes with ERROR");
    tap_access(1'b1, A_SCRATCH, 32'h1, 2, rdata, err, polls);
    check(err, "write in BIST reset completes with ERROR");
    rst_n = 1'b1;
    model_reset();
    tap_idle(6);
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(!captured[36], "NOT_READY clears after rst_n is released");
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "SCRATCH reset by the BIST reset");
    tap_checked(1'b0, A_RUN_CFG, 32'd0, RA_MIN_IDLE, "RUN_CFG reset by the BIST reset");
  endtask

  // Test-Logic-Reset while the BIST clock holds an access: its late result is dropped
  task automatic test_tlr_discard();
    logic [31:0] rdata;
    bit err;
    int polls;
    m_scratch = 32'h0000_7777;
    tap_access(1'b1, A_SCRATCH, 32'h0000_7777, RA_MIN_IDLE, rdata, err, polls);
    #3ns;
    clk_run = 1'b0;
    regacc_scan(1'b1, 1'b0, A_SCRATCH, 32'd0, 2, captured);
    tap_tms_reset();
    tap_to_idle();
    tap_ir(IR_REGACC, ir_captured);
    clk_run = 1'b1;
    tap_idle(10);
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
    check(captured[36:32] == 5'b00000, $sformatf(
          "result of an access cut by Test-Logic-Reset is dropped, status %b", captured[36:32]));
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "access after Test-Logic-Reset");
  endtask

  // Reset of each domain alone at offsets of a TAP access
  task automatic test_domain_resets();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    bit err;
    int polls;
    for (int domain = 0; domain < 4; domain++) begin
      for (int offset = 0; offset < 24; offset++) begin
        for (int write = 0; write < 2; write++) begin
          old_value = rnd();
          new_value = rnd();
          tap_checked(1'b1, A_SCRATCH, old_value, RA_MIN_IDLE, "reset test setup");
          if (domain == 0 || domain == 1) begin
            // TRST or Test-Logic-Reset, counted in TCK cycles after the update
            regacc_scan(1'b1, write == 1, A_SCRATCH, new_value, 0, captured);
            tap_idle(offset / 2);
            wait_tenths(10 * rnd_range(0, 45));
            if (domain == 0) tap_trst();
            else tap_tms_reset();
            tap_to_idle();
            tap_ir(IR_REGACC, ir_captured);
            regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 2, captured);
            check(!captured[32] && !captured[35] && !captured[34], $sformatf(
                  "TAP reset %0d at offset %0d forgets the access", domain, offset));
            tap_idle(10);
            tap_access(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, rdata, err, polls);
            check(!err && (rdata == old_value || (write == 1 && rdata == new_value)), $sformatf(
                  "TAP reset at offset %0d leaves 0x%08h in SCRATCH", offset, rdata));
            m_scratch = rdata;
          end else begin
            // BIST or APB reset, counted in BIST cycles from Exit1-DR of the GO scan, so the
            // first offsets fall before the update
            fork
              tap_access(write == 1, A_SCRATCH, new_value, RA_MIN_IDLE, rdata, err, polls);
              begin
                @(tap_exit1);
                repeat (offset) @(posedge clk);
                wait_tenths(rnd_range(0, 120));
                if (domain == 2) begin
                  rst_n = 1'b0;
                  #40ns;
                  rst_n = 1'b1;
                end else begin
                  presetn = 1'b0;
                  #40ns;
                  presetn = 1'b1;
                end
              end
            join
            if (domain == 2) begin
              if (!err && write == 0)
                check(rdata == old_value || rdata == 32'd0,
                      "read across a BIST reset gives the value before or after it");
              model_reset();
              tap_idle(8);

              // A write answered with ERROR must not land after the reset
              if (err || write == 0) begin
                tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "SCRATCH after BIST reset");
              end else begin
                tap_access(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, rdata, err, polls);
                check(!err && (rdata == 32'd0 || rdata == new_value),
                      "write completed across a BIST reset");
                m_scratch = rdata;
              end
              tap_checked(1'b0, A_BUDGET, 32'd0, RA_MIN_IDLE, "BUDGET after BIST reset");
            end else begin
              check(!err, "TAP access across an APB reset completes");
              if (write == 0) check(rdata == old_value, "TAP read across an APB reset");
              m_scratch = (write == 1) ? new_value : old_value;
              tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "SCRATCH after APB reset");
            end
          end
          tap_checked(1'b1, A_SCRATCH, 32'h600D_0000 + 32'(offset), RA_MIN_IDLE, "next access");
          tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "next access");
        end
      end
    end
  endtask


  // GO scans whose Update-DR comes 1 to 6 TCK cycles after rst_n is released. The host
  // waits in Pause-DR for the release, so the update edge can be placed exactly. From 3
  // cycles on the access must be served, earlier ones may also end with ERROR.
  localparam realtime TCK_PERIOD = 2 * TCK_HALF;
  localparam int SERVED_FROM = 3;

  task automatic go_scan_after_release(input bit write, input logic [11:0] a,
                                       input logic [31:0] data, input int cycles,
                                       input bit short_reset, output realtime update_gap);
    logic [43:0] word;
    realtime released;
    realtime phase;
    bit out_bit;
    word = {1'b1, write, a[11:2], data};
    if (!short_reset) rst_n = 1'b0;
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int i = 0; i < 44; i++) tck_cycle(i == 43, word[i], out_bit);
    tck_step(1'b0);
    check(tap_state == S_PAUSE_DR, "host waits in Pause-DR");
    tap_idle(2);

    // The release falls in the first of d + 1 cycles that end with Update-DR, at a random
    // point, so the update edge is d to d + 1 TCK periods after it
    if (short_reset) begin
      rst_n = 1'b0;
      #25ns;
    end
    phase = 0.5ns * rnd_range(1, 99);
    fork
      begin
        #(phase);
        rst_n = 1'b1;
        released = $realtime;
        model_reset();
      end
      begin
        tap_idle(cycles - 1);
        tck_step(1'b1);
        tck_cycle(1'b1, 1'b0, out_bit);
      end
    join
    update_gap = $realtime - released;
    check(tap_state == S_UPDATE_DR, "host reaches Update-DR");
    tap_idle(1);
  endtask

  task automatic test_after_bist_reset();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] value;
    realtime gap;
    bit err;
    int polls;
    int max_polls;
    int refused[7];
    int trials[7];
    for (int d = 1; d <= 6; d++) begin
      refused[d] = 0;
      trials[d]  = 0;
    end
    max_polls = 0;
    tap_ir(IR_REGACC, ir_captured);
    for (int round = 0; round < 8; round++) begin
      for (int d = 1; d <= 6; d++) begin
        for (int write = 0; write < 2; write++) begin
          value = rnd();
          tap_checked(1'b1, A_SCRATCH, value, RA_MIN_IDLE, "setup before a BIST reset");
          value = rnd();
          go_scan_after_release(write == 1, (write == 1 || round % 2 == 0) ? A_SCRATCH : A_ID,
                                value, d, round % 2 == 1, gap);
          check(gap >= d * TCK_PERIOD && gap < (d + 1) * TCK_PERIOD, $sformatf(
                "Update-DR %0t after rst_n, %0d TCK cycles wanted", gap, d));

          // Poll until DONE
          polls = 0;
          err   = 1'b0;
          rdata = 32'd0;
          forever begin
            regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, RA_MIN_IDLE, captured);
            polls++;
            if (captured[32]) begin
              rdata = captured[31:0];
              err   = captured[35];
              break;
            end
            if (polls > 20) begin
              check(0, $sformatf("access %0d TCK cycles after rst_n never completed", d));
              break;
            end
          end
          trials[d]++;
          if (err) refused[d]++;
          if (polls > max_polls) max_polls = polls;
          if (d >= SERVED_FROM)
            check(!err, $sformatf("access %0d TCK cycles after rst_n ended with ERROR", d));
          if (write == 0) begin
            expected = (round % 2 == 0) ? 32'd0 : model_read(A_ID);
            check(rdata == (err ? 32'd0 : expected), $sformatf(
                  "read %0d TCK cycles after rst_n gave 0x%08h, ERROR %0d", d, rdata, err));
          end else begin
            check(rdata == 32'd0, "a write captures zero data");
            if (!err) m_scratch = value;
          end
          tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "SCRATCH after an access after rst_n");
          tap_checked(1'b0, A_BUDGET, 32'd0, RA_MIN_IDLE, "BUDGET after an access after rst_n");
        end
      end
    end
    for (int d = 1; d <= 6; d++)
      $display(
          "%s: Update-DR %0d TCK cycles after rst_n: %0d of %0d refused",
          TB_NAME,
          d,
          refused[d],
          trials[d]
      );
    $display("%s: at most %0d polls after rst_n", TB_NAME, max_polls);
  endtask


  // rst_n asserted at every BIST cycle offset after the Update-DR of an access. It may end
  // normally only when the register file had served it before the reset, and once an
  // offset ends normally every later one must too.
  task automatic bist_reset_trial(input bit write, input int offset, input int phase_tenths,
                                  input realtime hold, output bit normal, output bit served);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    bit err;
    int polls;
    old_value = rnd() | 32'h1;
    new_value = ~old_value;
    tap_checked(1'b1, A_SCRATCH, old_value, RA_MIN_IDLE, "setup of an in-flight reset");
    served = 1'b0;
    fork
      tap_access(write == 1, A_SCRATCH, new_value, RA_MIN_IDLE, rdata, err, polls);
      begin
        @(tap_updated);
        repeat (offset) @(posedge clk);
        wait_tenths(phase_tenths);
        served = write ? (u_acc.u_regs.scratch_q == new_value) : 1'b0;
        rst_n  = 1'b0;
        #(hold);
        rst_n = 1'b1;
      end
    join
    model_reset();
    normal = !err;
    if (write == 0 && !err) begin
      served = 1'b1;
      check(rdata == old_value, $sformatf(
            "read with rst_n at offset %0d gave 0x%08h, expected 0x%08h", offset, rdata, old_value
            ));
    end
    if (write == 1)
      check(!normal || served, $sformatf(
            "write with rst_n at offset %0d completed normally but was not served", offset));
    tap_idle(8);
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "write in flight at rst_n is cleared");
    tap_checked(1'b1, A_SCRATCH, 32'h600D_0000 + 32'(offset), RA_MIN_IDLE, "next access");
    tap_checked(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, "next access");
  endtask

  task automatic test_bist_reset_in_flight();
    realtime holds[2] = '{25ns, 60ns};
    int phases[3] = '{5, 61, 117};
    bit normal;
    bit served;
    bit seen_normal;
    string outcomes;
    int first_normal;
    tap_ir(IR_REGACC, ir_captured);
    foreach (holds[h]) begin
      foreach (phases[p]) begin
        for (int write = 0; write < 2; write++) begin
          seen_normal = 1'b0;
          outcomes = "";
          first_normal = -1;
          for (int offset = 0; offset < 32; offset++) begin
            bist_reset_trial(write == 1, offset, phases[p], holds[h], normal, served);
            outcomes = {outcomes, normal ? (served ? "S" : "N") : "E"};
            if (normal && first_normal < 0) first_normal = offset;
            check(normal || !seen_normal, $sformatf(
                  "%s at offset %0d refused after an earlier offset completed",
                  (write == 1) ? "write" : "read",
                  offset
                  ));
            seen_normal |= normal;
          end
          check(first_normal > 0, $sformatf(
                "some offset of a %s gives ERROR and a later one completes, first %0d",
                (write == 1) ? "write" : "read",
                first_normal
                ));
          $display("%s: rst_n %0t in flight, %s, phase %0d: %s", TB_NAME, holds[h],
                   (write == 1) ? "write" : "read", phases[p], outcomes);
        end
      end
    end
  endtask

  initial begin
    start_env();
    test_ir_and_idcode();
    test_regacc();
    test_min_idle();
    test_refused();
    test_waiting_access();
    test_not_ready();
    test_tlr_discard();
    test_domain_resets();
    test_after_bist_reset();
    test_bist_reset_in_flight();
    finish_env();
  end

endmodule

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
      tap_checked(1'b0, 12'h048, 32'd0, idle, "unmapped read gives ERROR");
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

  initial begin
    start_env();
    test_ir_and_idcode();
    test_regacc();
    test_min_idle();
    test_refused();
    test_not_ready();
    test_tlr_discard();
    test_domain_resets();
    finish_env();
  end

endmodule

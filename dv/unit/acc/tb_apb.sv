// Unit test of the APB side of hb_acc and its register file
module tb_apb;
  localparam string TB_NAME = "tb_apb";

  `include "tb_acc_env.svh"

  // Addresses that every sweep visits
  logic [11:0] sweep[$];

  task automatic build_sweep();
    sweep.delete();
    for (int a = 0; a < 12'h100; a += 4) sweep.push_back(12'(a));
    for (int i = 0; i < 64; i++) sweep.push_back(A_MEM_STAT + 12'(4 * i));
    for (int i = 0; i < 33; i++) begin
      for (int s = 0; s < 4; s++) sweep.push_back(A_REPAIR + 12'(16 * i + 4 * s));
    end
    for (int e = 0; e < 64; e += 9) begin
      sweep.push_back(A_PROG + 12'(8 * e));
      sweep.push_back(A_PROG + 12'(8 * e + 4));
    end
    sweep.push_back(A_PROG + 12'h1FC);
    for (int k = 0; k < 20; k++) sweep.push_back(A_PARAM + 12'(4 * k));
    sweep.push_back(A_PARAM + 12'h1FC);
    for (int e = 0; e <= LOG_DEPTH && e < 64; e += (e < LOG_DEPTH - 2) ? 5 : 1) begin
      sweep.push_back(A_LOG + 12'(32 * e));
      sweep.push_back(A_LOG + 12'(32 * e + 28));
    end
    for (int i = 0; i < 33; i++) begin
      for (int s = 0; s < 4; s++) sweep.push_back(A_SPARE + 12'(16 * i + 4 * s));
    end
    sweep.push_back(12'hFFC);
  endtask

  // Reset values and every register read once
  task automatic test_reset_values();
    build_sweep();
    foreach (sweep[i]) apb_read(sweep[i], "reset value");
    check_outputs("after reset");
    check(irq === 1'b0, "irq low after reset");
  endtask

  // Access types with all ones, zeros and random data, then PSTRB
  task automatic test_access_types();
    int starts;
    int aborts;
    int appends;
    int applies;
    for (int a = 0; a < 12'h100; a += 4) begin
      starts  = start_pulses;
      aborts  = abort_pulses;
      appends = fuse_append_pulses;
      applies = repair_apply_pulses;
      apb_write(12'(a), 32'hFFFF_FFFF, "all ones");
      settle(4);
      if (12'(a) == A_CMD) begin
        // Several commands in one write are refused, with every other bit of it
        check(
            start_pulses == starts && abort_pulses == aborts && fuse_append_pulses == appends &&
              repair_apply_pulses == applies,
            "CMD all ones is refused and gives no command pulse");
      end else begin
        check(
            start_pulses == starts && abort_pulses == aborts && fuse_append_pulses == appends &&
              repair_apply_pulses == applies,
            $sformatf("no command pulse from 0x%03h", a));
      end
      apb_read(12'(a), "after all ones");
      apb_write(12'(a), 32'd0, "all zeros");
      apb_read(12'(a), "after all zeros");
      apb_write(12'(a), rnd(), "random");
      apb_read(12'(a), "after random");
    end
    check_outputs("after access types");

    for (int i = 0; i < 200; i++) begin
      logic [11:0] a;
      logic [ 3:0] strb;
      a = 12'(4 * rnd_range(0, 34));
      if (a == A_CMD) continue;
      strb = 4'(rnd());
      apb_checked(1'b1, a, rnd(), strb, "PSTRB");
      apb_read(a, "after PSTRB");
    end
    check_outputs("after PSTRB");

    // Command bytes with a low strobe do nothing
    starts = start_pulses;
    aborts = abort_pulses;
    apb_checked(1'b1, A_CMD, 32'h0000_0033, 4'b1110, "CMD without byte 0");
    settle(4);
    check(start_pulses == starts && abort_pulses == aborts, "CMD byte 0 strobe low gives no pulse");
    apb_checked(1'b1, A_CMD, 32'h0000_0002, 4'b0001, "ABORT alone");
    settle(4);
    check(abort_pulses == aborts + 1 && start_pulses == starts, "ABORT alone gives one pulse");
  endtask

  // ERR: sticky set by pulses, write-one-to-clear by byte, set wins over clear
  task automatic pulse_err(logic [10:0] bits);
    @(posedge clk);
    #1ns;
    err_set = bits;
    @(posedge clk);
    #1ns;
    err_set = 11'd0;
    m_err |= 32'(bits);
  endtask

  task automatic test_err();
    pulse_err(11'h7FF);
    settle(2);
    apb_read(A_ERR, "ERR after set pulses");
    apb_checked(1'b1, A_ERR, 32'h0000_0505, 4'b0001, "ERR clear byte 0");
    apb_read(A_ERR, "ERR after byte 0 clear");
    apb_checked(1'b1, A_ERR, 32'hFFFF_FFFF, 4'b0010, "ERR clear byte 1");
    apb_read(A_ERR, "ERR after byte 1 clear");
    pulse_err(11'h421);
    apb_read(A_ERR, "ERR after a second set");

    // A set pulse in the cycle the clear commits wins
    fork
      apb_checked(1'b1, A_ERR, 32'h0000_07FF, 4'b0011, "ERR clear against a set");
      begin
        // The edge that loads the write into the register file; the pulse then sits in
        // the cycle in which the clear commits
        @(posedge clk iff (u_acc.u_regs.regs_valid && u_acc.u_regs.regs_write &&
                            u_acc.u_regs.regs_addr == A_ERR));
        #1ns;
        err_set = 11'h010;
        @(posedge clk);
        #1ns;
        err_set = 11'd0;
      end
    join
    m_err = 32'h0000_0010;
    settle(2);
    apb_read(A_ERR, "ERR keeps the bit set in the clearing cycle");
    apb_write(A_ERR, 32'h0000_07FF, "ERR clear all");
    apb_read(A_ERR, "ERR clear");
  endtask

  // Every PSLVERR case of the table
  task automatic test_pslverr();
    logic [11:0] holes[$];
    logic [31:0] rdata;
    bit err;
    bit aborted;
    int waits;
    int starts;
    holes = {
      12'h04C,
      12'h058,
      12'h05C,
      12'h064,
      12'h068,
      12'h06C,
      12'h08C,
      12'h0FC,
      12'h640,
      12'h7FC,
      12'hFFC
    };
    if (NMEM < 64) holes.push_back(A_MEM_STAT + 12'(4 * NMEM));
    if (NMEM < 32) holes.push_back(A_REPAIR + 12'(16 * NMEM));
    if (SPARES < 4) holes.push_back(A_REPAIR + 12'(4 * SPARES));
    if (LOG_DEPTH < 64) holes.push_back(A_LOG + 12'(32 * LOG_DEPTH));
    foreach (holes[i]) begin
      apb_checked(1'b0, holes[i], 32'd0, 4'd0, "unmapped read");
      apb_checked(1'b1, holes[i], 32'hDEAD_BEEF, 4'hF, "unmapped write");
    end

    // The byte offset bits are not decoded
    apb_read(A_SCRATCH + 12'd2, "byte offset ignored");

    // Read-only registers and windows
    foreach (sweep[i]) begin
      logic [31:0] writable;
      bit guarded;
      if (reg_kind(sweep[i], writable, guarded) == K_RO) begin
        apb_checked(1'b1, sweep[i], rnd(), 4'hF, "read-only write");
        apb_read(sweep[i], "read-only unchanged");
      end
    end

    // Run registers, program store and parameter table while busy or in power-on
    for (int held = 0; held < 2; held++) begin
      sched_busy  = held == 0;
      sched_owner = (held == 0) ? 2'd2 : 2'd1;
      settle(2);
      foreach (sweep[i]) begin
        logic [31:0] writable;
        bit guarded;
        if (reg_kind(sweep[i], writable, guarded) == K_RW && guarded) begin
          apb_checked(1'b1, sweep[i], rnd(), 4'hF, "guarded write while busy");
          apb_read(sweep[i], "guarded register unchanged");
        end
      end
      apb_write(A_SCRATCH, rnd(), "SCRATCH while busy");
      apb_write(A_SAFE_PERIOD, rnd(), "SAFE_PERIOD while busy");
    end
    sched_busy  = 1'b0;
    sched_owner = 2'd0;
    settle(2);

    // START conditions
    for (int alg = 0; alg < 32; alg++) begin
      apb_write(A_RUN_CFG, 32'(alg), "ALG select");
      starts = start_pulses;
      apb_checked(1'b1, A_CMD, 32'h1, 4'h1, $sformatf("START with ALG %0d", alg));
      settle(4);
      check(start_pulses == starts + ((alg <= 10 || alg == 12 || alg == 31) ? 1 : 0), $sformatf(
            "start pulse count with ALG %0d", alg));
    end
    apb_write(A_RUN_CFG, 32'h4, "ALG March C-");
    for (int state = 0; state < 6; state++) begin
      sched_owner = (state < 3) ? 2'(state + 1) : 2'd0;
      sched_busy  = state == 3;
      sched_ready = state != 4;
      settle(2);
      starts = start_pulses;
      apb_checked(1'b1, A_CMD, 32'h1, 4'h1, $sformatf("START in engine state %0d", state));
      settle(4);
      check(start_pulses == starts + ((state == 5) ? 1 : 0), $sformatf(
            "start pulse count in engine state %0d", state));
    end
    sched_owner = 2'd0;
    sched_busy = 1'b0;
    sched_ready = 1'b1;

    // BIST domain in reset
    rst_n = 1'b0;
    settle(8);
    for (int i = 0; i < 4; i++) begin
      apb_access(i % 2 == 1, A_SCRATCH, 32'h1111_2222, 4'hF, rdata, err, aborted, waits);
      check(!aborted && err, "access while the BIST domain is in reset gives PSLVERR");
      check(rdata == 32'd0, "read data zero while the BIST domain is in reset");
      check(waits <= 4, $sformatf("PSLVERR after %0d wait states in BIST reset", waits));
    end

    // presetn released while the BIST domain is in reset
    presetn = 1'b0;
    #40ns;
    presetn = 1'b1;
    settle(1);
    apb_access(1'b0, A_ID, 32'd0, 4'h0, rdata, err, aborted, waits);
    check(!aborted && err && rdata == 32'd0, "PSLVERR after presetn released in BIST reset");
    check(waits <= 4, $sformatf("PSLVERR after %0d wait states after presetn", waits));
    @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    model_reset();
    settle(10);
    apb_read(A_RUN_CFG, "after BIST reset release");
    test_reset_values();
  endtask

  // irq follows STATUS.DONE and IRQ_EN.DONE, or STATUS.LOG_WAIT and IRQ_EN.LOG, registered
  task automatic test_irq();
    sched_done = 1'b0;
    log_status = 32'd0;
    apb_write(A_IRQ_EN, 32'h1, "IRQ_EN on");
    settle(3);
    check(irq === 1'b0, "irq low while STATUS.DONE is low");
    @(posedge clk);
    #1ns;
    sched_done = 1'b1;
    @(posedge clk);
    #1ns;
    check(irq === 1'b1, "irq one cycle after STATUS.DONE");
    apb_write(A_IRQ_EN, 32'h0, "IRQ_EN off");
    settle(2);
    check(irq === 1'b0, "irq low with IRQ_EN off");
    sched_done = 1'b0;
    apb_write(A_IRQ_EN, 32'h2, "IRQ_EN.LOG on");
    settle(3);
    check(irq === 1'b0, "irq low while LOG_WAIT is low");
    @(posedge clk);
    #1ns;
    log_status = 32'h0001_0000;
    @(posedge clk);
    #1ns;
    check(irq === 1'b1, "irq one cycle after LOG_WAIT");
    sched_done = 1'b1;
    apb_write(A_IRQ_EN, 32'h1, "IRQ_EN.DONE only");
    settle(2);
    check(irq === 1'b1, "irq from DONE with LOG off");
    sched_done = 1'b0;
    settle(2);
    check(irq === 1'b0, "irq low with LOG_WAIT and IRQ_EN.LOG off");
    log_status = 32'd0;
  endtask

  // SAFE_FAILED and SAFE_SKIPPED: set by pulses, write-one-to-clear. irq and alarm follow
  // ERR.SAFE and ERR.GNT.
  task automatic test_safe_bits();
    logic [NMEM-1:0] bits;
    bits = NMEM'({$urandom, $urandom}) | NMEM'(1);
    @(posedge clk);
    #1ns;
    safe_failed_set  = bits;
    safe_skipped_set = ~bits;
    @(posedge clk);
    #1ns;
    safe_failed_set  = '0;
    safe_skipped_set = '0;
    m_safe_failed    = widen(bits);
    m_safe_skipped   = widen(~bits);
    settle(2);
    apb_read(A_SAFE_FAILED, "SAFE_FAILED after set pulses");
    apb_read(A_SAFE_SKIPPED, "SAFE_SKIPPED after set pulses");
    apb_checked(1'b1, A_SAFE_FAILED, 32'h0000_00FF, 4'b0001, "SAFE_FAILED clear byte 0");
    apb_read(A_SAFE_FAILED, "SAFE_FAILED after byte 0 clear");
    apb_write(A_SAFE_SKIPPED, 32'hFFFF_FFFF, "SAFE_SKIPPED clear all");
    apb_read(A_SAFE_SKIPPED, "SAFE_SKIPPED clear");
    apb_write(A_SAFE_FAILED, 32'hFFFF_FFFF, "SAFE_FAILED clear all");
    apb_read(A_SAFE_FAILED, "SAFE_FAILED clear");

    sched_done = 1'b0;
    log_status = 32'd0;
    apb_write(A_IRQ_EN, 32'h4, "IRQ_EN.SAFE on");
    settle(3);
    check(irq === 1'b0 && alarm === 1'b0, "irq and alarm low without ERR.SAFE");
    pulse_err(11'h200);
    settle(2);
    check(irq === 1'b1 && alarm === 1'b1, "irq and alarm with ERR.SAFE");
    apb_write(A_ERR, 32'h200, "ERR.SAFE clear");
    m_err = 32'd0;
    settle(2);
    check(irq === 1'b0 && alarm === 1'b0, "alarm falls when software clears ERR.SAFE");
    pulse_err(11'h008);
    settle(2);
    check(irq === 1'b1 && alarm === 1'b0, "irq with ERR.GNT, no alarm");
    apb_write(A_IRQ_EN, 32'h3, "IRQ_EN.SAFE off");
    settle(3);
    check(irq === 1'b0, "irq low with IRQ_EN.SAFE off");
    apb_write(A_ERR, 32'h008, "ERR.GNT clear");
    m_err = 32'd0;
    apb_write(A_IRQ_EN, 32'h0, "IRQ_EN off");
  endtask

  // LOG_FREE goes out on the window bus
  task automatic test_log_free();
    int writes = unit_log_free_writes;
    apb_write(A_LOG_FREE, 32'h0000_00A5, "LOG_FREE");
    check(unit_log_free_writes == writes + 1 && unit_log_free_last == 32'h0000_00A5,
          "LOG_FREE write reaches the log window");
    apb_read(A_LOG_FREE, "LOG_FREE reads zero");
  endtask

  // Random traffic against the model
  task automatic test_random(int count);
    logic [11:0] a;
    bit write;
    int pick;
    for (int i = 0; i < count; i++) begin
      pick = rnd_range(0, 99);
      if (pick < 45) a = 12'(4 * rnd_range(0, 35));
      else if (pick < 55) a = A_MEM_STAT + 12'(4 * rnd_range(0, 40));
      else if (pick < 62) a = A_REPAIR + 12'(4 * rnd_range(0, 140));
      else if (pick < 75) a = A_PROG + 12'(4 * rnd_range(0, 127));
      else if (pick < 85) a = A_PARAM + 12'(4 * rnd_range(0, 20));
      else a = A_LOG + 12'(4 * rnd_range(0, 8 * LOG_DEPTH + 16));
      write = rnd() % 2 == 0;
      apb_checked(write, a, rnd(), write ? 4'(rnd()) : 4'd0, "random traffic");
      repeat (rnd_range(0, 5)) @(posedge pclk);
      if (rnd_range(0, 9) == 0) begin
        settle(4);
        randomize_inputs();
        sched_busy  = rnd_range(0, 3) == 0;
        sched_owner = 2'(rnd_range(0, 5) < 3 ? 0 : rnd_range(0, 3));
        sched_ready = rnd_range(0, 5) != 0;
        if (rnd_range(0, 3) == 0) pulse_err(11'(rnd()));
        settle(2);
      end
    end
    sched_busy  = 1'b0;
    sched_owner = 2'd0;
    sched_ready = 1'b1;
    settle(4);
    check_outputs("after random traffic");
  endtask

  // TAP and APB on one register at once
  task automatic test_collision();
    logic [31:0] apb_value_written;
    logic [31:0] tap_value_written;
    logic [31:0] tap_rdata;
    logic [31:0] apb_rdata;
    logic [31:0] final_value;
    bit tap_err;
    bit apb_err;
    bit aborted;
    int polls;
    int waits;
    logic [43:0] captured;
    logic [3:0] ir_captured;
    tap_ir(IR_REGACC, ir_captured);
    for (int i = 0; i < 24; i++) begin
      apb_value_written = rnd();
      tap_value_written = rnd();
      fork
        tap_access(1'b1, A_SCRATCH, tap_value_written, RA_MIN_IDLE, tap_rdata, tap_err, polls);
        begin
          @(tap_updated);
          wait_tenths(10 * rnd_range(0, 40));
          apb_access(1'b1, A_SCRATCH, apb_value_written, 4'hF, apb_rdata, apb_err, aborted, waits);
        end
      join
      check(!tap_err && !apb_err, "both writes of a collision complete");
      apb_access(1'b0, A_SCRATCH, 32'd0, 4'h0, final_value, apb_err, aborted, waits);
      check(final_value == apb_value_written || final_value == tap_value_written, $sformatf(
            "collision leaves 0x%08h, neither write", final_value));
      m_scratch = final_value;

      // A read against a write sees the old or the new value
      apb_value_written = rnd();
      fork
        tap_access(1'b0, A_SCRATCH, 32'd0, RA_MIN_IDLE, tap_rdata, tap_err, polls);
        begin
          @(tap_updated);
          wait_tenths(10 * rnd_range(0, 60));
          apb_access(1'b1, A_SCRATCH, apb_value_written, 4'hF, apb_rdata, apb_err, aborted, waits);
        end
      join
      check(!tap_err && (tap_rdata == m_scratch || tap_rdata == apb_value_written),
            "TAP read against an APB write sees one of the values");
      m_scratch = apb_value_written;
      apb_read(A_SCRATCH, "after read collision");
    end
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, 0, captured);
  endtask

  // An access whose setup phase comes a few cycles after the APB side leaves reset
  task automatic first_access_after_reset(input int delay);
    int waits;
    @(posedge u_acc.apb_rst_n);
    repeat (delay) @(posedge pclk);
    #1ns;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_ID;
    pstrb = 4'd0;
    @(posedge pclk);
    #1ns;
    penable = 1'b1;
    waits   = 0;
    do begin
      @(posedge pclk);
      waits++;
    end while (pready !== 1'b1 && waits < 100);
    check(pslverr === 1'b0 && prdata == model_read(A_ID), $sformatf(
          "access %0d cycles after the APB reset, PSLVERR %b", delay, pslverr));
    #1ns;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Reset of each domain alone at cycle offsets of an APB write and read
  task automatic test_domain_resets();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    bit err;
    bit aborted;
    bit refused;
    int waits;
    realtime access_start;
    realtime reset_fall;
    for (int domain = 0; domain < 3; domain++) begin
      for (int offset = 0; offset < 30; offset += (domain == 2) ? 3 : 1) begin
        for (int write = 0; write < 2; write++) begin
          old_value = rnd();
          new_value = rnd();
          apb_write(A_SCRATCH, old_value, "reset test setup");
          apb_write(A_RUN_CFG, 32'h0001_0203, "reset test setup");
          // The access starts six cycles in, so the first offsets reset just before it
          fork
            begin
              repeat (6) @(posedge pclk);
              access_start = $realtime;
              apb_access(write == 1, A_SCRATCH, new_value, 4'hF, rdata, err, aborted, waits);
            end
            begin
              repeat (offset) @(posedge clk);
              wait_tenths(rnd_range(0, 120));
              case (domain)
                0: begin
                  presetn = 1'b0;
                  #30ns;
                  presetn = 1'b1;
                end
                1: begin
                  reset_fall = $realtime;
                  rst_n = 1'b0;
                  #40ns;
                  rst_n = 1'b1;
                end
                default: begin
                  trst_n = 1'b0;
                  #60ns;
                  trst_n = 1'b1;
                end
              endcase
            end
          join
          if (domain == 2) for (int k = 0; k < 3; k++) tck_step(1'b1);
          settle(12);
          tap_state = S_RESET;
          case (domain)
            0: begin
              // A write that ended with PSLVERR met the reset before it was sent
              refused = !aborted && err;
              apb_access(1'b0, A_SCRATCH, 32'd0, 4'h0, rdata, err, aborted, waits);
              check(!err && (rdata == old_value || (write == 1 && !refused && rdata == new_value)),
                    $sformatf("presetn at offset %0d leaves 0x%08h in SCRATCH", offset, rdata));
              m_scratch = rdata;
              m_run_cfg = 32'h0001_0203;
            end
            1: begin
              check(!aborted, "APB access across a BIST reset completes");
              if (!err && write == 0)
                check(rdata == old_value || rdata == 32'd0,
                      "read across a BIST reset gives the value before or after it");
              model_reset();

              // A write answered with PSLVERR must not land after the reset
              if (err || write == 0) apb_read(A_SCRATCH, "SCRATCH after BIST reset");
              else begin
                // A write that had started when rst_n fell was either served before it and
                // cleared by it, or refused. Only one whose setup phase may have come after
                // the assertion can land.
                apb_access(1'b0, A_SCRATCH, 32'd0, 4'h0, rdata, err, aborted, waits);
                check(
                    !err && (rdata == 32'd0 || (rdata == new_value &&
                      reset_fall < access_start + 2 * PCLK_HALF + 1ns)),
                    "write completed across a BIST reset");
                m_scratch = rdata;
              end
              apb_read(A_RUN_CFG, "RUN_CFG after BIST reset");
              apb_read(A_PARAM + 12'd4, "PARAM[1] after BIST reset");
            end
            default: begin
              check(!aborted && !err, "APB access across a TAP reset completes normally");
              if (offset < 4) begin
                // Right after presetn, with the BIST domain up, an access goes through
                presetn = 1'b0;
                #20ns;
                presetn = 1'b1;
                first_access_after_reset(offset);
              end
              if (write == 0) check(rdata == old_value, "APB read across a TAP reset");
              m_scratch = (write == 1) ? new_value : old_value;
              m_run_cfg = 32'h0001_0203;
              apb_read(A_SCRATCH, "SCRATCH after TAP reset");
            end
          endcase
          apb_write(A_SCRATCH, 32'h600D_0000 + 32'(offset), "next access after a reset");
          apb_read(A_SCRATCH, "next access after a reset");
          check_outputs("after a domain reset");
        end
      end
    end
  endtask


  // Accesses whose setup phase starts 1 to 6 PCLK cycles after rst_n is released. From 3
  // cycles on they must be served, earlier ones may also be refused.
  localparam realtime PCLK_PERIOD = 2 * PCLK_HALF;
  localparam int SERVED_FROM = 3;

  task automatic test_after_bist_reset();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    logic [31:0] expected;
    realtime released;
    bit err;
    bit aborted;
    int waits;
    int max_waits;
    int refused[7];
    int trials[7];
    for (int d = 1; d <= 6; d++) begin
      refused[d] = 0;
      trials[d]  = 0;
    end
    max_waits = 0;
    for (int round = 0; round < 12; round++) begin
      for (int d = 1; d <= 6; d++) begin
        for (int write = 0; write < 2; write++) begin
          old_value = rnd();
          new_value = rnd();
          apb_write(A_SCRATCH, old_value, "setup before a BIST reset");

          // Long and short resets, released at a random phase of both clocks
          @(posedge clk);
          wait_tenths(rnd_range(1, 120));
          rst_n = 1'b0;
          if (round % 2 == 0) #25ns;
          else #200ns;
          wait_tenths(rnd_range(1, 125));
          rst_n = 1'b1;
          released = $realtime;
          model_reset();

          // apb_access drives PSEL 1 ns after the next edge
          @(posedge pclk);
          while ($realtime + PCLK_PERIOD + 1ns - released < d * PCLK_PERIOD) @(posedge pclk);
          if (write == 1) apb_access(1'b1, A_SCRATCH, new_value, 4'hF, rdata, err, aborted, waits);
          else
            apb_access(1'b0, (round % 3 == 0) ? A_ID : A_SCRATCH, 32'd0, 4'h0, rdata, err, aborted,
                       waits);
          trials[d]++;
          if (err) refused[d]++;
          if (waits > max_waits) max_waits = waits;
          check(!aborted, $sformatf("access %0d PCLK cycles after rst_n completes", d));
          if (d >= SERVED_FROM)
            check(!err, $sformatf("access %0d PCLK cycles after rst_n refused", d));
          if (write == 0) begin
            expected = (round % 3 == 0) ? model_read(A_ID) : 32'd0;
            check(rdata == (err ? 32'd0 : expected), $sformatf(
                  "read %0d PCLK cycles after rst_n gave 0x%08h, PSLVERR %0d", d, rdata, err));
          end else if (!err) begin
            m_scratch = new_value;
          end
          apb_read(A_SCRATCH, "SCRATCH after an access right after rst_n");
          apb_read(A_RUN_CFG, "RUN_CFG after an access right after rst_n");
        end
      end
    end
    for (int d = 1; d <= 6; d++)
      $display(
          "%s: setup %0d PCLK cycles after rst_n: %0d of %0d refused",
          TB_NAME,
          d,
          refused[d],
          trials[d]
      );
    $display("%s: at most %0d wait states after rst_n", TB_NAME, max_waits);
  endtask

  // rst_n asserted at every PCLK offset of an access in flight. A normal completion is
  // allowed only when the register file had served the access before the reset, and once
  // an offset completes normally every later one must too.
  task automatic bist_reset_trial(input bit write, input int offset, input int phase_tenths,
                                  input realtime hold, input bit behind_reset, output bit normal,
                                  output bit served);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] rdata;
    bit err;
    bit aborted;
    bit finished;
    int waits;
    realtime asserted;
    old_value = rnd() | 32'h1;
    new_value = ~old_value;
    apb_write(A_SCRATCH, old_value, "setup of an in-flight reset");
    normal   = 1'b0;
    served   = 1'b0;
    finished = 1'b0;

    // The access may start while the link is still coming up after an earlier reset
    if (behind_reset) begin
      rst_n = 1'b0;
      #30ns;
      rst_n = 1'b1;
      repeat (SERVED_FROM) @(posedge pclk);
      old_value = 32'd0;
    end
    fork
      begin
        apb_access(write == 1, A_SCRATCH, new_value, 4'hF, rdata, err, aborted, waits);
        finished = 1'b1;
      end
      begin
        @(posedge psel);
        repeat (offset) @(posedge pclk);
        wait_tenths(phase_tenths);
        served = write ? (u_acc.u_regs.scratch_q == new_value) : 1'b0;
        if (finished) served = 1'b1;
        asserted = $realtime;
        rst_n = 1'b0;
        #(hold);
        rst_n = 1'b1;
      end
    join
    model_reset();
    check(!aborted, $sformatf("access with rst_n at offset %0d completes", offset));
    normal = !err;
    if (write == 0 && !err) begin
      // A read served before the reset returns the value it found there
      served = 1'b1;
      check(rdata == old_value, $sformatf(
            "read with rst_n at offset %0d gave 0x%08h, expected 0x%08h", offset, rdata, old_value
            ));
    end
    if (write == 1)
      check(!normal || served, $sformatf(
            "write with rst_n at offset %0d (%0t) completed normally but was not served",
            offset,
            asserted
            ));
    settle(8);
    apb_read(A_SCRATCH, "write in flight at rst_n is cleared or dropped");
    apb_write(A_SCRATCH, 32'h600D_0000 + 32'(offset), "next access after rst_n");
    apb_read(A_SCRATCH, "next access after rst_n");
  endtask

  task automatic test_bist_reset_in_flight();
    realtime holds[2] = '{25ns, 60ns};
    int phases[4] = '{5, 33, 71, 118};
    bit normal;
    bit served;
    bit seen_normal;
    string outcomes;
    int first_normal;
    for (int behind = 0; behind < 2; behind++) begin
      foreach (holds[h]) begin
        foreach (phases[p]) begin
          for (int write = 0; write < 2; write++) begin
            seen_normal = 1'b0;
            outcomes = "";
            first_normal = -1;
            for (int offset = 0; offset < 24; offset++) begin
              bist_reset_trial(write == 1, offset, phases[p], holds[h], behind == 1, normal,
                               served);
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
                  "some offset of a %s gives PSLVERR and a later one completes, first %0d",
                  (write == 1) ? "write" : "read",
                  first_normal
                  ));
            $display("%s: rst_n %0t in flight, %s, phase %0d, behind %0d: %s", TB_NAME, holds[h],
                     (write == 1) ? "write" : "read", phases[p], behind, outcomes);
          end
        end
      end
    end
  endtask

  initial begin
    start_env();
    test_reset_values();
    test_access_types();
    test_err();
    test_pslverr();
    test_irq();
    test_safe_bits();
    test_log_free();
    randomize_inputs();
    test_reset_values();
    test_random(3000);
    test_collision();
    test_domain_resets();
    test_after_bist_reset();
    test_bist_reset_in_flight();
    finish_env();
  end

endmodule

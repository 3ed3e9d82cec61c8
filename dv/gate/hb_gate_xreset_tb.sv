// Reset of the gate-level hb_top from unknown state, with por_en low or, under +por_en, high
`timescale 1ns / 1ps
module hb_gate_xreset_tb;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer RUN_CYCLES = 200;
  localparam integer CHECK_FROM = 4;

  // Chain length and power-on time limit from the memory table
  function automatic integer chain_length;
    input integer first_mem;
    integer mem;
    begin
      chain_length = 0;
      for (mem = first_mem; mem < HB_NMEM; mem = mem + 1) begin
        chain_length = chain_length + HB_SPARE_ROWS * (HB_MEM_RAW[16*mem+:16] + 1) +
            HB_SPARE_COLS * (HB_MEM_BW[16*mem+:16] + 1);
      end
    end
  endfunction

  // March C- of each group's deepest memory at 10N+64 with 320 cycles of slack, the fuse
  // load, the broadcast and a margin. The limit only catches a hang.
  function automatic integer por_limit;
    input integer margin;
    integer group;
    integer mem;
    integer deepest;
    begin
      por_limit = margin + 4 * HB_FUSE_WORDS + 2 * chain_length(0) + 16;
      for (group = 0; group < HB_NGRP; group = group + 1) begin
        deepest = 0;
        for (mem = 0; mem < HB_NMEM; mem = mem + 1) begin
          if (HB_MEM_GROUP[16*mem+:16] == group && HB_MEM_DEPTH[16*mem+:16] > deepest) begin
            deepest = HB_MEM_DEPTH[16*mem+:16];
          end
        end
        por_limit = por_limit + 10 * deepest + 64 + 320;
      end
    end
  endfunction

  localparam integer READY_LIMIT = por_limit(1024);

  reg clk = 1'b0;
  reg tck = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg trst_n = 1'b0;
  reg presetn = 1'b0;
  reg por_en = 1'b0;
  reg [HB_WAW_SUM-1:0] fn_waddr = {HB_WAW_SUM{1'b0}};

  wire tdo;
  wire tdo_en;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire ready;
  wire ready_pass;
  wire irq;
  wire alarm;
  wire [HB_DW_SUM-1:0] fn_rdata;
  wire [HB_NMEM-1:0] mem_ce;
  wire [HB_NMEM-1:0] mem_we;
  wire [HB_AW_SUM-1:0] mem_addr;
  wire [HB_WAW_SUM-1:0] mem_waddr;
  wire [HB_DW_SUM-1:0] mem_wdata;
  wire [HB_DW_SUM-1:0] mem_bmask;
  wire [HB_NMEM-1:0] own_req;
  wire [HB_NMEM-1:0] own_intact;
  wire rep_shift;
  wire rep_update;
  wire rep_capture;
  wire [HB_NMEM-1:0] rep_sdi;
  wire [HB_FUSE_AW-1:0] fuse_addr;
  wire fuse_rd;
  wire fuse_pgm;
  wire [4:0] fuse_pgm_bit;

  always #6.25 clk = ~clk;
  always #25.0 tck = ~tck;
  always #6.25 pclk = ~pclk;

  // Inputs idle but for the write addresses, blank fuses, and memories and repair ports that
  // read zero
  hb_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .tck(tck),
      .trst_n(trst_n),
      .tms(1'b1),
      .tdi(1'b0),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .pclk(pclk),
      .presetn(presetn),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr({HB_REG_AW{1'b0}}),
      .pprot(3'b000),
      .pstrb(4'b0000),
      .pwdata(32'h0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .por_en(por_en),
      .por_repair_en(1'b0),
      .ready(ready),
      .ready_pass(ready_pass),
      .irq(irq),
      .alarm(alarm),
      .fn_ce({HB_NMEM{1'b0}}),
      .fn_we({HB_NMEM{1'b0}}),
      .fn_addr({HB_AW_SUM{1'b0}}),
      .fn_waddr(fn_waddr),
      .fn_wdata({HB_DW_SUM{1'b0}}),
      .fn_bmask({HB_DW_SUM{1'b0}}),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_waddr(mem_waddr),
      .mem_wdata(mem_wdata),
      .mem_bmask(mem_bmask),
      .mem_rdata({HB_DW_SUM{1'b0}}),
      .own_req(own_req),
      .own_gnt({HB_NMEM{1'b0}}),
      .own_intact(own_intact),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi(rep_sdi),
      .rep_sdo({HB_NMEM{1'b0}}),
      .fuse_addr(fuse_addr),
      .fuse_rd(fuse_rd),
      .fuse_rdata(32'h0),
      .fuse_pgm(fuse_pgm),
      .fuse_pgm_bit(fuse_pgm_bit),
      .fuse_busy(1'b0)
  );

  // Control outputs
  wire [14+4*HB_NMEM-1:0] control = {
    tdo_en,
    pready,
    pslverr,
    ready,
    ready_pass,
    irq,
    alarm,
    rep_shift,
    rep_update,
    rep_capture,
    fuse_rd,
    fuse_pgm,
    mem_ce,
    mem_we,
    own_req,
    own_intact
  };

  integer cycle;
  integer last_cycle;
  integer ready_cycle;
  integer unknown_cycles;
  integer fuse_reads;
  integer updates;
  integer accesses;
  integer waddr_checks;
  integer waddr_mismatches;
  integer bit_index;
  reg [HB_NMEM-1:0] ce_past;
  reg failed;

  initial begin
    por_en = $test$plusargs("por_en");
    unknown_cycles = 0;
    fuse_reads = 0;
    updates = 0;
    accesses = 0;
    waddr_checks = 0;
    waddr_mismatches = 0;
    ready_cycle = -1;
    failed = 1'b0;
    last_cycle = RESET_CYCLES + RUN_CYCLES - 1;
    if (por_en) last_cycle = RESET_CYCLES + READY_LIMIT + RUN_CYCLES;
    cycle = 0;
    while (cycle <= last_cycle) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) begin
        rst_n   = 1'b1;
        presetn = 1'b1;
      end
      if (cycle == RESET_CYCLES + 2) trst_n = 1'b1;
      if (cycle >= CHECK_FROM && $isunknown(control)) begin
        if (unknown_cycles < 10) $display("cycle %0d: control outputs %b", cycle, control);
        unknown_cycles = unknown_cycles + 1;
      end

      // Power-on progress
      if (cycle > RESET_CYCLES) begin
        if (fuse_rd === 1'b1) fuse_reads = fuse_reads + 1;
        if (rep_update === 1'b1) updates = updates + 1;
        if (mem_ce !== ce_past) accesses = accesses + 1;
        if (ready === 1'b1 && ready_cycle < 0) begin
          ready_cycle = cycle - RESET_CYCLES;
          if (cycle + RUN_CYCLES < last_cycle) last_cycle = cycle + RUN_CYCLES;
        end
      end
      ce_past = mem_ce;

      // Write addresses pass straight through while no memory is in test mode, that is in
      // reset and after ready. A new random value goes in every cycle.
      if (cycle >= CHECK_FROM && (cycle <= RESET_CYCLES || ready_cycle >= 0)) begin
        waddr_checks = waddr_checks + 1;
        if (mem_waddr !== fn_waddr) begin
          if (waddr_mismatches < 10) begin
            $display("cycle %0d: mem_waddr %h against fn_waddr %h", cycle, mem_waddr, fn_waddr);
          end
          waddr_mismatches = waddr_mismatches + 1;
        end
      end
      for (bit_index = 0; bit_index < HB_WAW_SUM; bit_index = bit_index + 1) begin
        fn_waddr[bit_index] = $random;
      end
      cycle = cycle + 1;
    end

    if (unknown_cycles != 0) begin
      $error("xreset: a control output was unknown on %0d cycles", unknown_cycles);
      failed = 1'b1;
    end
    if (waddr_checks == 0 || waddr_mismatches != 0) begin
      $error("xreset: mem_waddr differed from fn_waddr on %0d of %0d cycles", waddr_mismatches,
             waddr_checks);
      failed = 1'b1;
    end
    if (por_en) begin
      if (ready_cycle < 0) begin
        $error("xreset: ready did not rise within %0d cycles of the release with por_en high",
               READY_LIMIT);
        failed = 1'b1;
      end else if (fuse_reads == 0 || updates != 1 || accesses == 0) begin
        $error("xreset: the power-on sequence gave %0d fuse reads, %0d updates and %0d memory enable changes",
               fuse_reads, updates, accesses);
        failed = 1'b1;
      end
    end
    if (!failed) begin
      $display("xreset: %0d control outputs known on every cycle from %0d to %0d, por_en %0d",
               $bits(control), CHECK_FROM, last_cycle, por_en);
      $display("xreset: mem_waddr equal to a random fn_waddr on all %0d cycles checked",
               waddr_checks);
      if (por_en) begin
        $display("xreset: ready %0d cycles after the release (limit %0d), ready_pass %b, %0d fuse reads, %0d update, %0d memory enable changes",
                 ready_cycle, READY_LIMIT, ready_pass, fuse_reads, updates, accesses);
      end
    end
    $finish;
  end

endmodule

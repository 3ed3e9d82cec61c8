// Reset of the gate-level hb_top from unknown state: every control output must be known
// from the fourth BIST clock of reset on, and stay known for 200 cycles after release.
`timescale 1ns / 1ps
module hb_gate_xreset_tb;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer RUN_CYCLES = 200;
  localparam integer CHECK_FROM = 4;

  reg clk = 1'b0;
  reg tck = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg trst_n = 1'b0;
  reg presetn = 1'b0;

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

  // Inputs idle, memories and fuses quiet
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
      .por_en(1'b0),
      .por_repair_en(1'b0),
      .ready(ready),
      .ready_pass(ready_pass),
      .irq(irq),
      .alarm(alarm),
      .fn_ce({HB_NMEM{1'b0}}),
      .fn_we({HB_NMEM{1'b0}}),
      .fn_addr({HB_AW_SUM{1'b0}}),
      .fn_wdata({HB_DW_SUM{1'b0}}),
      .fn_bmask({HB_DW_SUM{1'b0}}),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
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
  integer unknown_cycles;

  initial begin
    unknown_cycles = 0;
    for (cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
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
    end
    if (unknown_cycles != 0) begin
      $error("xreset: a control output was unknown on %0d cycles", unknown_cycles);
    end else begin
      $display("xreset: %0d control outputs known on every cycle from %0d to %0d", $bits(control),
               CHECK_FROM, RESET_CYCLES + RUN_CYCLES - 1);
    end
    $finish;
  end

endmodule

// Shared environment of the hb_acc unit tests, included inside each testbench module

`include "hb_cfg.vh"

// Clocks: BIST and APB near 80 MHz and drifting against each other, TCK at 20 MHz
localparam realtime CLK_HALF = 6.25ns;
localparam realtime PCLK_HALF = 6.27ns;
localparam realtime TCK_HALF = 25ns;
localparam int WATCHDOG_CYCLES = 4_000_000;

// Register map as interface.rst gives it
localparam logic [11:0] A_ID = 12'h000;
localparam logic [11:0] A_BUILD = 12'h004;
localparam logic [11:0] A_CMD = 12'h008;
localparam logic [11:0] A_RUN_CFG = 12'h00C;
localparam logic [11:0] A_GROUP_EN = 12'h010;
localparam logic [11:0] A_MEM_EN = 12'h014;
localparam logic [11:0] A_BUDGET = 12'h018;
localparam logic [11:0] A_WDOG = 12'h01C;
localparam logic [11:0] A_STATUS = 12'h020;
localparam logic [11:0] A_ERR = 12'h024;
localparam logic [11:0] A_MEM_DONE = 12'h028;
localparam logic [11:0] A_MEM_FAIL = 12'h02C;
localparam logic [11:0] A_MEM_SKIP = 12'h030;
localparam logic [11:0] A_MEM_UNREP = 12'h034;
localparam logic [11:0] A_MEM_REPAIRED = 12'h038;
localparam logic [11:0] A_IRQ_EN = 12'h03C;
localparam logic [11:0] A_ERR_INFO = 12'h040;
localparam logic [11:0] A_SCRATCH = 12'h044;
localparam logic [11:0] A_MEM_PORTS = 12'h048;
localparam logic [11:0] A_LOG_STATUS = 12'h050;
localparam logic [11:0] A_LOG_FREE = 12'h054;
localparam logic [11:0] A_FUSE_STATUS = 12'h060;
localparam logic [11:0] A_SAFE_CTRL = 12'h070;
localparam logic [11:0] A_SAFE_PERIOD = 12'h074;
localparam logic [11:0] A_SAFE_MASK = 12'h078;
localparam logic [11:0] A_SAFE_GNT_TO = 12'h07C;
localparam logic [11:0] A_SAFE_STATUS = 12'h080;
localparam logic [11:0] A_SAFE_FAILED = 12'h084;
localparam logic [11:0] A_SAFE_SKIPPED = 12'h088;
localparam logic [11:0] A_MEM_STAT = 12'h100;
localparam logic [11:0] A_REPAIR = 12'h200;
localparam logic [11:0] A_PROG = 12'h400;
localparam logic [11:0] A_PARAM = 12'h600;
localparam logic [11:0] A_LOG = 12'h800;
localparam logic [11:0] A_SPARE = 12'hC00;

localparam int K_NONE = 0;
localparam int K_RO = 1;
localparam int K_RW = 2;
localparam int K_WO = 3;
localparam int K_W1C = 4;
localparam int K_W1P = 5;

localparam int NMEM = HB_NMEM;
localparam int NGRP = HB_NGRP;
localparam int SPARES = HB_SPARE_ROWS + HB_SPARE_COLS;
localparam int LOG_DEPTH = HB_LOG_DEPTH;
localparam logic [31:0] MEM_ALL = (NMEM >= 32) ? 32'hFFFF_FFFF : ((32'd1 << NMEM) - 1);
localparam logic [31:0] GRP_ALL = (32'd1 << NGRP) - 1;

// TAP
localparam logic [3:0] IR_IDCODE = 4'b0001;
localparam logic [3:0] IR_REGACC = 4'b1000;
localparam logic [3:0] IR_BYPASS = 4'b1111;
localparam logic [31:0] IDCODE_VALUE = 32'h1B15_7A5B;
localparam int RA_MIN_IDLE = 4;

localparam int S_RESET = 0;
localparam int S_IDLE = 1;
localparam int S_SELECT_DR = 2;
localparam int S_CAPTURE_DR = 3;
localparam int S_SHIFT_DR = 4;
localparam int S_EXIT1_DR = 5;
localparam int S_PAUSE_DR = 6;
localparam int S_EXIT2_DR = 7;
localparam int S_UPDATE_DR = 8;
localparam int S_SELECT_IR = 9;
localparam int S_CAPTURE_IR = 10;
localparam int S_SHIFT_IR = 11;
localparam int S_EXIT1_IR = 12;
localparam int S_PAUSE_IR = 13;
localparam int S_EXIT2_IR = 14;
localparam int S_UPDATE_IR = 15;

// Results
int passed = 0;
int failed = 0;
int reported = 0;

function automatic void check(bit condition, string what);
  if (condition) passed++;
  else begin
    failed++;
    if (reported < 60) begin
      reported++;
      $display("%s: FAIL at %0t: %s", TB_NAME, $time, what);
    end
  end
endfunction

// Deterministic random numbers, the same in every simulator
logic [31:0] rnd_state = 32'h1234_5678;

function automatic logic [31:0] rnd();
  rnd_state ^= rnd_state << 13;
  rnd_state ^= rnd_state >> 17;
  rnd_state ^= rnd_state << 5;
  return rnd_state;
endfunction

function automatic int rnd_range(int low, int high);
  return low + int'(rnd() % (high - low + 1));
endfunction

// Device under test
logic clk = 1'b0;
logic rst_n = 1'b1;
logic tck = 1'b0;
logic trst_n = 1'b1;
logic tms = 1'b1;
logic tdi = 1'b0;
wire tdo;
wire tdo_en;
logic pclk = 1'b0;
logic presetn = 1'b1;
logic psel = 1'b0;
logic penable = 1'b0;
logic pwrite = 1'b0;
logic [11:0] paddr = 12'd0;
logic [2:0] pprot = 3'd0;
logic [3:0] pstrb = 4'd0;
logic [31:0] pwdata = 32'd0;
wire [31:0] prdata;
wire pready;
wire pslverr;
wire irq;
wire acc_cmd_start_p;
wire acc_cmd_abort_p;
wire acc_cmd_fuse_append_p;
wire acc_cmd_repair_apply_p;
wire [4:0] acc_run_alg;
wire [5:0] acc_run_ustart;
wire acc_run_log_en;
wire acc_run_bira_en;
wire acc_run_repair_en;
wire [NGRP-1:0] acc_group_en;
wire [NMEM-1:0] acc_mem_en;
wire [15:0] acc_budget;
wire [31:0] acc_wdog;
wire [31:0] acc_safe_ctrl;
wire [31:0] acc_safe_period;
wire [NMEM-1:0] acc_safe_mask;
wire [15:0] acc_safe_gnt_to;
wire acc_win_rd;
wire acc_win_wr;
wire [11:0] acc_win_addr;
wire [31:0] acc_win_wdata;
wire [3:0] acc_win_strb;
logic [31:0] seq_win_rdata = 32'd0;
logic [31:0] log_win_rdata = 32'd0;
logic [31:0] fuse_win_rdata = 32'd0;
logic sched_busy = 1'b0;
logic sched_done = 1'b0;
logic sched_pass = 1'b0;
logic sched_aborted = 1'b0;
logic [1:0] sched_owner = 2'd0;
logic [1:0] sched_group = 2'd0;
logic sched_ready = 1'b1;
logic sched_ready_pass = 1'b1;
logic sched_por_ran = 1'b0;
logic [5:0] seq_cur_elem = 6'd0;
logic [10:0] err_set = 11'd0;
logic [31:0] err_info = 32'd0;
logic [NMEM-1:0] mem_done = '0;
logic [NMEM-1:0] mem_fail = '0;
logic [NMEM-1:0] mem_skip = '0;
logic [NMEM-1:0] mem_unrep = '0;
logic [NMEM-1:0] mem_repaired = '0;
logic [NMEM*16-1:0] mem_fail_count = '0;
logic [31:0] log_status = 32'd0;
logic [31:0] fuse_status = 32'd0;
logic [31:0] safe_status = 32'd0;
logic [NMEM-1:0] safe_failed_set = '0;
logic [NMEM-1:0] safe_skipped_set = '0;
logic [NMEM*SPARES-1:0] spare_tested;
logic [NMEM*2*SPARES-1:0] spare_count;
logic [NMEM*SPARES-1:0] spare_more;
logic [NMEM*2*SPARES*13-1:0] spare_pos;
wire alarm;
wire acc_cmd_pend;

// BIST-domain reset, synchronized as the top level does it
wire acc_rst_n;

hb_rst_sync u_rst_sync (
    .clk(clk),
    .rst_in_n(rst_n),
    .rst_out_n(acc_rst_n)
);

hb_acc u_acc (
    .clk(clk),
    .rst_n(rst_n),
    .acc_rst_n(acc_rst_n),
    .tck(tck),
    .trst_n(trst_n),
    .tms(tms),
    .tdi(tdi),
    .tdo(tdo),
    .tdo_en(tdo_en),
    .pclk(pclk),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pprot(pprot),
    .pstrb(pstrb),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .alarm(alarm),
    .acc_cmd_pend(acc_cmd_pend),
    .acc_cmd_start_p(acc_cmd_start_p),
    .acc_cmd_abort_p(acc_cmd_abort_p),
    .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
    .acc_cmd_repair_apply_p(acc_cmd_repair_apply_p),
    .acc_run_alg(acc_run_alg),
    .acc_run_ustart(acc_run_ustart),
    .acc_run_log_en(acc_run_log_en),
    .acc_run_bira_en(acc_run_bira_en),
    .acc_run_repair_en(acc_run_repair_en),
    .acc_group_en(acc_group_en),
    .acc_mem_en(acc_mem_en),
    .acc_budget(acc_budget),
    .acc_wdog(acc_wdog),
    .acc_safe_ctrl(acc_safe_ctrl),
    .acc_safe_period(acc_safe_period),
    .acc_safe_mask(acc_safe_mask),
    .acc_safe_gnt_to(acc_safe_gnt_to),
    .acc_win_rd(acc_win_rd),
    .acc_win_wr(acc_win_wr),
    .acc_win_addr(acc_win_addr),
    .acc_win_wdata(acc_win_wdata),
    .acc_win_strb(acc_win_strb),
    .seq_win_rdata(seq_win_rdata),
    .log_win_rdata(log_win_rdata),
    .fuse_win_rdata(fuse_win_rdata),
    .sched_busy(sched_busy),
    .sched_done(sched_done),
    .sched_pass(sched_pass),
    .sched_aborted(sched_aborted),
    .sched_owner(sched_owner),
    .sched_group(sched_group),
    .sched_ready(sched_ready),
    .sched_ready_pass(sched_ready_pass),
    .sched_por_ran(sched_por_ran),
    .seq_cur_elem(seq_cur_elem),
    .err_set(err_set),
    .err_info(err_info),
    .mem_done(mem_done),
    .mem_fail(mem_fail),
    .mem_skip(mem_skip),
    .mem_unrep(mem_unrep),
    .mem_repaired(mem_repaired),
    .mem_fail_count(mem_fail_count),
    .log_status(log_status),
    .fuse_status(fuse_status),
    .safe_status(safe_status),
    .safe_failed_set(safe_failed_set),
    .safe_skipped_set(safe_skipped_set),
    .spare_tested(spare_tested),
    .spare_count(spare_count),
    .spare_more(spare_more),
    .spare_pos(spare_pos)
);

// The BIST clock can be held to keep an access in flight
bit clk_run = 1'b1;

always begin
  #(CLK_HALF);
  if (clk_run) clk = ~clk;
end

always #(PCLK_HALF) pclk = ~pclk;

// Watchdog
int clk_cycles = 0;
always @(posedge clk) begin
  clk_cycles++;
  if (clk_cycles > WATCHDOG_CYCLES) begin
    $display("%s: watchdog expired after %0d cycles", TB_NAME, clk_cycles);
    $display("%s: %0d passed, %0d failed", TB_NAME, passed, failed + 1);
    $fatal(1, "%s: watchdog", TB_NAME);
  end
end

// Window owners as the testbench models them
function automatic bit in_prog(logic [11:0] a);
  return a >= A_PROG && a < A_PROG + 12'h200;
endfunction
function automatic bit in_param(logic [11:0] a);
  return a >= A_PARAM && a < A_PARAM + 12'h040;
endfunction
function automatic bit in_log(logic [11:0] a);
  return a >= A_LOG && int'(a) < int'(A_LOG) + 32 * LOG_DEPTH;
endfunction
function automatic bit in_repair(logic [11:0] a);
  return a >= A_REPAIR && int'(a) < int'(A_REPAIR) + 16 * NMEM && int'(a[3:2]) < SPARES;
endfunction
function automatic bit in_spare(logic [11:0] a);
  return a >= A_SPARE && int'(a) < int'(A_SPARE) + 16 * NMEM && int'(a[3:2]) < SPARES;
endfunction

// Spare-test records: a fixed pattern per memory and spare, so every SPARE read can be
// predicted from its address
function automatic logic [31:0] spare_word(int entry);
  logic [12:0] pos0 = 13'(entry * 37 + 5);
  logic [12:0] pos1 = 13'(8191 - entry * 53);
  return {1'(entry % 3 == 1), 2'(entry % 4), pos1, 2'd0, 1'(entry % 2), pos0};
endfunction

initial begin
  for (int entry = 0; entry < NMEM * SPARES; entry++) begin
    logic [31:0] word = spare_word(entry);
    spare_pos[2*entry*13+:13] = word[12:0];
    spare_tested[entry] = word[13];
    spare_pos[(2*entry+1)*13+:13] = word[28:16];
    spare_count[2*entry+:2] = word[30:29];
    spare_more[entry] = word[31];
  end
end

// Log and repair tables hold fixed contents a test can predict
function automatic logic [31:0] log_pattern(logic [11:0] a);
  return {4'hC, 8'(a[11:4]), 4'h3, 4'(a[3:0]), 12'h5A7} ^ {20'd0, a};
endfunction
function automatic logic [31:0] fuse_pattern(logic [11:0] a);
  return {15'd0, a[2], 3'd0, 13'(a * 12'd37)};
endfunction

function automatic logic [6:0] prog_slot(logic [11:0] a);
  return 7'((a - A_PROG) >> 2);
endfunction
function automatic logic [3:0] param_slot(logic [11:0] a);
  return 4'((a - A_PARAM) >> 2);
endfunction

// Delay in steps of a tenth of a nanosecond
task automatic wait_tenths(input int tenths);
  repeat (tenths) #0.1ns;
endtask

logic [31:0] unit_prog[128];
logic [31:0] unit_param[16];
int unit_win_writes = 0;
int unit_log_free_writes = 0;
logic [31:0] unit_log_free_last = 32'd0;

function automatic logic [31:0] byte_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

task automatic unit_reset();
  for (int i = 0; i < 128; i++) unit_prog[i] = 32'd0;
  for (int i = 0; i < 16; i++) unit_param[i] = 32'd0;
  unit_param[1] = 32'd16;
  unit_param[2] = 32'd1024;
endtask

initial unit_reset();

always @(negedge rst_n) unit_reset();

always @(posedge clk) begin
  logic [31:0] mask;
  seq_win_rdata  <= 32'd0;
  log_win_rdata  <= 32'd0;
  fuse_win_rdata <= 32'd0;
  if (rst_n === 1'b1) begin
    if (acc_win_rd === 1'b1 && acc_win_wr === 1'b1) check(0, "window read and write together");
    if (acc_win_rd === 1'b1) begin
      if (in_prog(acc_win_addr)) seq_win_rdata <= unit_prog[prog_slot(acc_win_addr)];
      else if (in_param(acc_win_addr)) seq_win_rdata <= unit_param[param_slot(acc_win_addr)];
      else if (in_log(acc_win_addr)) log_win_rdata <= log_pattern(acc_win_addr);
      else if (in_repair(acc_win_addr)) fuse_win_rdata <= fuse_pattern(acc_win_addr);
      else check(0, $sformatf("window read of 0x%03h, which no unit owns", acc_win_addr));
    end
    if (acc_win_wr === 1'b1) begin
      unit_win_writes++;
      mask = byte_mask(acc_win_strb);
      if (in_prog(acc_win_addr) || in_param(acc_win_addr))
        check(!sched_busy && sched_owner != 2'd1, "window write while the engine is busy");
      if (in_prog(acc_win_addr)) begin
        unit_prog[prog_slot(acc_win_addr)] = (unit_prog[prog_slot(acc_win_addr)] & ~mask) |
            (acc_win_wdata & mask);
      end else if (in_param(acc_win_addr) && acc_win_addr != A_PARAM) begin
        unit_param[param_slot(acc_win_addr)] = (unit_param[param_slot(acc_win_addr)] & ~mask) |
            (acc_win_wdata & mask);
      end else if (acc_win_addr == A_LOG_FREE) begin
        unit_log_free_writes++;
        unit_log_free_last = acc_win_wdata;
      end else begin
        check(0, $sformatf("window write to 0x%03h", acc_win_addr));
      end
    end
  end
end

// Command pulses
int start_pulses = 0;
int abort_pulses = 0;
int fuse_append_pulses = 0;
int repair_apply_pulses = 0;

always @(posedge clk) begin
  if (acc_cmd_start_p === 1'b1) start_pulses++;
  if (acc_cmd_abort_p === 1'b1) abort_pulses++;
  if (acc_cmd_fuse_append_p === 1'b1) fuse_append_pulses++;
  if (acc_cmd_repair_apply_p === 1'b1) repair_apply_pulses++;
end

// Register model, written from the register map
logic [31:0] m_run_cfg;
logic [31:0] m_group_en;
logic [31:0] m_mem_en;
logic [31:0] m_budget;
logic [31:0] m_wdog;
logic [31:0] m_err;
logic [31:0] m_irq_en;
logic [31:0] m_safe_failed;
logic [31:0] m_safe_skipped;
logic [31:0] m_scratch;
logic [31:0] m_safe_ctrl;
logic [31:0] m_safe_period;
logic [31:0] m_safe_mask;
logic [31:0] m_safe_gnt_to;
logic [31:0] m_prog[128];
logic [31:0] m_param[16];

task automatic model_reset();
  m_run_cfg = 32'h0000_0004;
  m_group_en = GRP_ALL;
  m_mem_en = MEM_ALL;
  m_budget = 32'h0000_FFFF;
  m_wdog = 32'h0001_0000;
  m_err = 32'd0;
  m_irq_en = 32'd0;
  m_safe_failed = 32'd0;
  m_safe_skipped = 32'd0;
  m_scratch = 32'd0;
  m_safe_ctrl = 32'd0;
  m_safe_period = 32'h0010_0000;
  m_safe_mask = 32'd0;
  m_safe_gnt_to = 32'h0000_1000;
  for (int i = 0; i < 128; i++) m_prog[i] = 32'd0;
  for (int i = 0; i < 16; i++) m_param[i] = 32'd0;
  m_param[1] = 32'd16;
  m_param[2] = 32'd1024;
endtask

function automatic logic [31:0] widen(logic [NMEM-1:0] bits);
  logic [31:0] word = 32'd0;
  word[NMEM-1:0] = bits;
  return word;
endfunction

// Access type, writable bits and whether the engine guards it
function automatic int reg_kind(logic [11:0] a, output logic [31:0] writable, output bit guarded);
  writable = 32'd0;
  guarded  = 1'b0;
  a[1:0]   = 2'd0;
  if (a >= A_MEM_STAT && a < A_MEM_STAT + 12'h100)
    return ((int'(a) - int'(A_MEM_STAT)) < 4 * NMEM) ? K_RO : K_NONE;
  if (a >= A_REPAIR && a < A_PROG) return in_repair(a) ? K_RO : K_NONE;
  if (in_prog(a)) begin
    writable = 32'hFFFF_FFFF;
    guarded  = 1'b1;
    return K_RW;
  end
  if (a >= A_PARAM && a < A_LOG) begin
    if (!in_param(a)) return K_NONE;
    guarded = 1'b1;
    if (a == A_PARAM) return K_RO;
    writable = 32'hFFFF_FFFF;
    return K_RW;
  end
  if (a >= A_SPARE) return in_spare(a) ? K_RO : K_NONE;
  if (a >= A_LOG) return in_log(a) ? K_RO : K_NONE;
  case (a)
    A_ID, A_BUILD, A_STATUS, A_MEM_DONE, A_MEM_FAIL, A_MEM_SKIP, A_MEM_UNREP: return K_RO;
    A_MEM_REPAIRED, A_ERR_INFO, A_LOG_STATUS, A_FUSE_STATUS, A_SAFE_STATUS: return K_RO;
    A_MEM_PORTS: return K_RO;
    A_CMD: return K_W1P;
    A_ERR, A_SAFE_FAILED, A_SAFE_SKIPPED: return K_W1C;
    A_LOG_FREE: return K_WO;
    A_RUN_CFG: begin
      writable = 32'h0007_3F1F;
      guarded  = 1'b1;
    end
    A_GROUP_EN: begin
      writable = GRP_ALL;
      guarded  = 1'b1;
    end
    A_MEM_EN: begin
      writable = MEM_ALL;
      guarded  = 1'b1;
    end
    A_BUDGET: begin
      writable = 32'h0000_FFFF;
      guarded  = 1'b1;
    end
    A_WDOG: begin
      writable = 32'hFFFF_FFFF;
      guarded  = 1'b1;
    end
    A_IRQ_EN: writable = 32'h0000_0007;
    A_SCRATCH: writable = 32'hFFFF_FFFF;
    A_SAFE_CTRL: writable = 32'h0000_7F03;
    A_SAFE_PERIOD: writable = 32'hFFFF_FFFF;
    A_SAFE_MASK: writable = MEM_ALL;
    A_SAFE_GNT_TO: writable = 32'h0000_FFFF;
    default: return K_NONE;
  endcase
  return K_RW;
endfunction

// Two-port memories of each build as interface.rst lists them
function automatic logic [31:0] two_port_memories();
  case (HB_BUILD_ID)
    1: return (32'd1 << 3) | (32'd1 << 6) | (32'd1 << 13) | (32'd1 << 17) | (32'd1 << 27);
    2: return (32'd1 << 4) | (32'd1 << 5);
    3: return (32'd1 << 3) | (32'd1 << 6);
    default: return 32'hFFFF_FFFF;
  endcase
endfunction

function automatic logic [31:0] model_read(logic [11:0] a);
  int i;
  a[1:0] = 2'd0;
  if (a >= A_MEM_STAT && a < A_MEM_STAT + 12'h100) begin
    i = (int'(a) - int'(A_MEM_STAT)) / 4;
    return {
      11'd0,
      mem_repaired[i],
      mem_unrep[i],
      mem_skip[i],
      mem_done[i],
      mem_fail[i],
      mem_fail_count[16*i+:16]
    };
  end
  if (in_repair(a)) return fuse_pattern(a);
  if (in_prog(a)) return m_prog[prog_slot(a)];
  if (in_param(a)) return m_param[param_slot(a)];
  if (in_log(a)) return log_pattern(a);
  if (in_spare(a)) return spare_word(SPARES * int'(a[8:4]) + int'(a[3:2]));
  case (a)
    A_ID: return {16'h4842, 8'(HB_BUILD_ID), 8'h01};
    A_BUILD:
    return {
      8'd0,
      6'(LOG_DEPTH - 1),
      2'(HB_SPARE_COLS),
      2'd0,
      2'(HB_SPARE_ROWS),
      2'd0,
      2'(NGRP - 1),
      2'd0,
      6'(NMEM)
    };
    A_RUN_CFG: return m_run_cfg;
    A_GROUP_EN: return m_group_en;
    A_MEM_EN: return m_mem_en;
    A_BUDGET: return m_budget;
    A_WDOG: return m_wdog;
    A_STATUS:
    return {
      6'd0,
      sched_group,
      2'd0,
      seq_cur_elem,
      6'd0,
      sched_owner,
      log_status[16],
      sched_por_ran,
      sched_ready_pass,
      sched_ready,
      sched_aborted,
      sched_pass,
      sched_done,
      sched_busy
    };
    A_ERR: return m_err;
    A_MEM_DONE: return widen(mem_done);
    A_MEM_FAIL: return widen(mem_fail);
    A_MEM_SKIP: return widen(mem_skip);
    A_MEM_UNREP: return widen(mem_unrep);
    A_MEM_REPAIRED: return widen(mem_repaired);
    A_IRQ_EN: return m_irq_en;
    A_ERR_INFO: return err_info & 32'h0000_1F1F;
    A_SCRATCH: return m_scratch;
    A_MEM_PORTS: return two_port_memories();
    A_LOG_STATUS: return log_status & 32'h0000_FF3F;
    A_FUSE_STATUS: return fuse_status & 32'h00FF_FF03;
    A_SAFE_CTRL: return m_safe_ctrl;
    A_SAFE_PERIOD: return m_safe_period;
    A_SAFE_MASK: return m_safe_mask;
    A_SAFE_GNT_TO: return m_safe_gnt_to;
    A_SAFE_STATUS: return safe_status & 32'h1F01_0F1F;
    A_SAFE_FAILED: return m_safe_failed;
    A_SAFE_SKIPPED: return m_safe_skipped;
    default: return 32'd0;
  endcase
endfunction

// FUSE_STATUS bit 0 is BUSY and bit 1 LOADED
function automatic bit command_free();
  return sched_owner == 2'd0 && !sched_busy && sched_ready && !fuse_status[0];
endfunction

function automatic bit start_allowed();
  int alg = int'(m_run_cfg[4:0]);
  bit defined = (alg <= 10) || (alg == 12) || (alg == 31);
  return command_free() && defined && (!m_run_cfg[17] || fuse_status[1]);
endfunction

// Commands of one CMD write: START bit 0, FUSE_APPEND bit 4, REPAIR_APPLY bit 5
function automatic bit command_refused(logic [31:0] data, logic [3:0] strb);
  bit start = strb[0] && data[0];
  bit append = strb[0] && data[4];
  bit apply = strb[0] && data[5];
  if (int'(start) + int'(append) + int'(apply) > 1) return 1'b1;
  if (start && !start_allowed()) return 1'b1;
  if (append && !(command_free() && fuse_status[1])) return 1'b1;
  if (apply && !command_free()) return 1'b1;
  return 1'b0;
endfunction

function automatic bit engine_held();
  return sched_busy || sched_owner == 2'd1;
endfunction

// Expected outcome of an access: error flag and read data; applies writes to the model
function automatic bit model_access(bit write, logic [11:0] a, logic [31:0] data,
                                    logic [3:0] strb, output logic [31:0] rdata);
  logic [31:0] writable;
  logic [31:0] mask;
  bit guarded;
  int kind;
  kind  = reg_kind(a, writable, guarded);
  rdata = 32'd0;
  mask  = byte_mask(strb);
  if (kind == K_NONE) return 1'b1;
  if (!write) begin
    if (kind != K_WO && kind != K_W1P) rdata = model_read(a);
    return 1'b0;
  end
  if (kind == K_RO) return 1'b1;
  if (guarded && engine_held()) return 1'b1;
  if (kind == K_W1P) return command_refused(data, strb);
  if (kind == K_W1C) begin
    if (a == A_SAFE_FAILED) m_safe_failed &= ~(data & mask);
    else if (a == A_SAFE_SKIPPED) m_safe_skipped &= ~(data & mask);
    else m_err &= ~(data & mask & 32'h0000_07FF);
    return 1'b0;
  end
  if (kind == K_WO) return 1'b0;
  if (in_prog(a)) m_prog[prog_slot(a)] = (m_prog[prog_slot(a)] & ~mask) | (data & mask);
  else if (in_param(a)) m_param[param_slot(a)] = (m_param[param_slot(a)] & ~mask) | (data & mask);
  else begin
    case (a)
      A_RUN_CFG: m_run_cfg = ((m_run_cfg & ~mask) | (data & mask)) & writable;
      A_GROUP_EN: m_group_en = ((m_group_en & ~mask) | (data & mask)) & writable;
      A_MEM_EN: m_mem_en = ((m_mem_en & ~mask) | (data & mask)) & writable;
      A_BUDGET: m_budget = ((m_budget & ~mask) | (data & mask)) & writable;
      A_WDOG: m_wdog = ((m_wdog & ~mask) | (data & mask)) & writable;
      A_IRQ_EN: m_irq_en = ((m_irq_en & ~mask) | (data & mask)) & writable;
      A_SCRATCH: m_scratch = ((m_scratch & ~mask) | (data & mask)) & writable;
      A_SAFE_CTRL: m_safe_ctrl = ((m_safe_ctrl & ~mask) | (data & mask)) & writable;
      A_SAFE_PERIOD: m_safe_period = ((m_safe_period & ~mask) | (data & mask)) & writable;
      A_SAFE_MASK: m_safe_mask = ((m_safe_mask & ~mask) | (data & mask)) & writable;
      A_SAFE_GNT_TO: m_safe_gnt_to = ((m_safe_gnt_to & ~mask) | (data & mask)) & writable;
      default: ;
    endcase
  end
  return 1'b0;
endfunction

// Every register field that leaves the block must follow the model
task automatic check_outputs(string where);
  check(acc_run_alg == m_run_cfg[4:0], {where, ": acc_run_alg"});
  check(acc_run_ustart == m_run_cfg[13:8], {where, ": acc_run_ustart"});
  check({acc_run_repair_en, acc_run_bira_en, acc_run_log_en} == m_run_cfg[18:16], {
        where, ": run enables"});
  check(widen(acc_mem_en) == m_mem_en, {where, ": acc_mem_en"});
  check(32'(acc_group_en) == m_group_en, {where, ": acc_group_en"});
  check(32'(acc_budget) == m_budget, {where, ": acc_budget"});
  check(acc_wdog == m_wdog, {where, ": acc_wdog"});
  check(acc_safe_ctrl == m_safe_ctrl, {where, ": safe control"});
  check(acc_safe_period == m_safe_period, {where, ": acc_safe_period"});
  check(widen(acc_safe_mask) == m_safe_mask, {where, ": acc_safe_mask"});
  check(32'(acc_safe_gnt_to) == m_safe_gnt_to, {where, ": acc_safe_gnt_to"});
endtask

// Status inputs, changed only while no access is in flight
task automatic randomize_inputs();
  sched_done = rnd() % 2 == 0;
  sched_pass = rnd() % 2 == 0;
  sched_aborted = rnd() % 2 == 0;
  sched_group = 2'(rnd());
  sched_ready_pass = rnd() % 2 == 0;
  sched_por_ran = rnd() % 2 == 0;
  seq_cur_elem = 6'(rnd());
  err_info = rnd();
  for (int i = 0; i < NMEM; i++) begin
    mem_done[i] = rnd() % 2 == 0;
    mem_fail[i] = rnd() % 2 == 0;
    mem_skip[i] = rnd() % 2 == 0;
    mem_unrep[i] = rnd() % 2 == 0;
    mem_repaired[i] = rnd() % 2 == 0;
    mem_fail_count[16*i+:16] = 16'(rnd());
  end
  log_status  = rnd();
  fuse_status = rnd();
  safe_status = rnd();
endtask

// APB requester
task automatic apb_access(input bit write, input logic [11:0] a, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          output bit aborted, output int waits);
  aborted = 1'b0;
  waits = 0;
  rdata = 32'd0;
  err = 1'b0;
  @(posedge pclk);
  #1ns;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = a;
  pwdata = write ? data : 32'(rnd());
  pstrb = write ? strb : 4'd0;
  pprot = 3'(rnd());
  @(posedge pclk);
  #1ns;
  penable = 1'b1;
  forever begin
    @(posedge pclk);
    if (presetn !== 1'b1) begin
      aborted = 1'b1;
      break;
    end
    if (pready === 1'b1) break;
    waits++;
    if (waits > 2000) begin
      check(0, $sformatf("APB access to 0x%03h never completed", a));
      aborted = 1'b1;
      break;
    end
  end
  rdata = prdata;
  err   = pslverr;
  #1ns;
  psel = 1'b0;
  penable = 1'b0;
endtask

// Access that must complete; compares against the model
task automatic apb_checked(input bit write, input logic [11:0] a, input logic [31:0] data,
                           input logic [3:0] strb, input string what);
  logic [31:0] rdata;
  logic [31:0] expected;
  bit err;
  bit aborted;
  bit expected_err;
  int waits;
  apb_access(write, a, data, strb, rdata, err, aborted, waits);
  expected_err = model_access(write, a, data, strb, expected);
  check(!aborted, $sformatf("%s: APB %s 0x%03h aborted", what, write ? "write" : "read", a));
  check(err == expected_err, $sformatf(
        "%s: APB %s 0x%03h PSLVERR %0d, expected %0d",
        what,
        write ? "write" : "read",
        a,
        err,
        expected_err
        ));
  if (!write)
    check(rdata == expected, $sformatf(
          "%s: APB read 0x%03h gave 0x%08h, expected 0x%08h", what, a, rdata, expected));
  check(waits >= 2, $sformatf("%s: APB access with %0d wait states", what, waits));
endtask

task automatic apb_write(input logic [11:0] a, input logic [31:0] data, input string what);
  apb_checked(1'b1, a, data, 4'hF, what);
endtask

task automatic apb_read(input logic [11:0] a, input string what);
  apb_checked(1'b0, a, 32'd0, 4'h0, what);
endtask

function automatic logic [31:0] apb_value(logic [11:0] a);
  return model_read(a);
endfunction

// TAP host: TMS and TDI change on the falling edge, TDO is sampled at the rising edge
int   tap_state = S_RESET;
event tap_updated;
event tap_exit1;
bit   tap_check_en = 1'b1;

function automatic int tap_next(int state, bit tms_value);
  case (state)
    S_RESET: return tms_value ? S_RESET : S_IDLE;
    S_IDLE: return tms_value ? S_SELECT_DR : S_IDLE;
    S_SELECT_DR: return tms_value ? S_SELECT_IR : S_CAPTURE_DR;
    S_CAPTURE_DR: return tms_value ? S_EXIT1_DR : S_SHIFT_DR;
    S_SHIFT_DR: return tms_value ? S_EXIT1_DR : S_SHIFT_DR;
    S_EXIT1_DR: return tms_value ? S_UPDATE_DR : S_PAUSE_DR;
    S_PAUSE_DR: return tms_value ? S_EXIT2_DR : S_PAUSE_DR;
    S_EXIT2_DR: return tms_value ? S_UPDATE_DR : S_SHIFT_DR;
    S_UPDATE_DR: return tms_value ? S_SELECT_DR : S_IDLE;
    S_SELECT_IR: return tms_value ? S_RESET : S_CAPTURE_IR;
    S_CAPTURE_IR: return tms_value ? S_EXIT1_IR : S_SHIFT_IR;
    S_SHIFT_IR: return tms_value ? S_EXIT1_IR : S_SHIFT_IR;
    S_EXIT1_IR: return tms_value ? S_UPDATE_IR : S_PAUSE_IR;
    S_PAUSE_IR: return tms_value ? S_EXIT2_IR : S_PAUSE_IR;
    S_EXIT2_IR: return tms_value ? S_UPDATE_IR : S_SHIFT_IR;
    default: return tms_value ? S_SELECT_DR : S_IDLE;
  endcase
endfunction

task automatic tck_cycle(input bit tms_value, input bit tdi_value, output bit tdo_value);
  bit shifting;
  tms = tms_value;
  tdi = tdi_value;
  #(TCK_HALF);
  tdo_value = tdo;
  shifting  = tap_state == S_SHIFT_IR || tap_state == S_SHIFT_DR;
  if (tap_check_en && trst_n === 1'b1)
    check(tdo_en === shifting, $sformatf("tdo_en %b in TAP state %0d", tdo_en, tap_state));
  tck = 1'b1;
  if (trst_n === 1'b1) tap_state = tap_next(tap_state, tms_value);
  #(TCK_HALF);
  tck = 1'b0;
  if (tap_state == S_UPDATE_DR)->tap_updated;
  if (tap_state == S_EXIT1_DR)->tap_exit1;
endtask

task automatic tck_step(input bit tms_value);
  bit unused_tdo;
  tck_cycle(tms_value, 1'b0, unused_tdo);
endtask

// TDO may move only on a falling edge of TCK
always @(tdo) begin
  if (trst_n === 1'b1 && tck === 1'b1 && $time > 0)
    check(0, "tdo changed on a rising edge of tck");
end

task automatic tap_trst();
  bit unused_tdo;
  trst_n = 1'b0;
  tap_state = S_RESET;
  for (int i = 0; i < 2; i++) tck_cycle(1'b1, 1'b0, unused_tdo);
  trst_n = 1'b1;
  for (int i = 0; i < 3; i++) tck_step(1'b1);
endtask

task automatic tap_tms_reset();
  for (int i = 0; i < 5; i++) tck_step(1'b1);
  check(tap_state == S_RESET, "five TMS-high cycles reach Test-Logic-Reset");
endtask

task automatic tap_to_idle();
  if (tap_state == S_RESET || tap_state == S_UPDATE_DR || tap_state == S_UPDATE_IR)
    tck_step(1'b0);
  if (tap_state != S_IDLE) check(0, $sformatf("TAP host lost its way in state %0d", tap_state));
endtask

// Scan from Run-Test/Idle or an Update state, ending in Update; LSB first
task automatic tap_scan(input bit ir, input int bits, input logic [127:0] data_in,
                        output logic [127:0] data_out);
  bit out_bit;
  data_out = '0;
  if (tap_state == S_RESET) tck_step(1'b0);
  tck_step(1'b1);
  if (ir) tck_step(1'b1);
  tck_step(1'b0);
  tck_step(1'b0);
  for (int i = 0; i < bits; i++) begin
    tck_cycle(i == bits - 1, data_in[i], out_bit);
    data_out[i] = out_bit;
  end
  tck_step(1'b1);
endtask

task automatic tap_ir(input logic [3:0] code, output logic [3:0] captured);
  logic [127:0] data_out;
  tap_scan(1'b1, 4, 128'(code), data_out);
  captured = data_out[3:0];
  tck_step(1'b0);
endtask

task automatic tap_idle(input int cycles);
  for (int i = 0; i < cycles; i++) tck_step(1'b0);
endtask

// One register-access scan; returns what was captured before the update
task automatic regacc_scan(input bit go, input bit write, input logic [11:0] a,
                           input logic [31:0] data, input int idle_after,
                           output logic [43:0] captured);
  logic [127:0] data_out;
  tap_scan(1'b0, 44, 128'({go, write, a[11:2], data}), data_out);
  captured = data_out[43:0];
  tap_idle(idle_after);
endtask

// A TAP access polled to completion; polls counts the captures it took
task automatic tap_access(input bit write, input logic [11:0] a, input logic [31:0] data,
                          input int idle, output logic [31:0] rdata, output bit err,
                          output int polls);
  logic [43:0] captured;
  regacc_scan(1'b1, write, a, data, idle, captured);
  polls = 0;
  rdata = 32'd0;
  err   = 1'b0;
  forever begin
    regacc_scan(1'b0, 1'b0, 12'd0, 32'd0, idle, captured);
    polls++;
    check(captured[43:37] == 7'd0, "REGACC capture has zero above NOT_READY");
    if (captured[32]) begin
      check(!captured[33], "DONE and BUSY together");
      rdata = captured[31:0];
      err   = captured[35];
      break;
    end
    if (polls > 50) begin
      check(0, $sformatf("TAP access to 0x%03h never completed", a));
      break;
    end
  end
endtask

task automatic tap_checked(input bit write, input logic [11:0] a, input logic [31:0] data,
                           input int idle, input string what);
  logic [31:0] rdata;
  logic [31:0] expected;
  bit err;
  bit expected_err;
  int polls;
  tap_access(write, a, data, idle, rdata, err, polls);
  expected_err = model_access(write, a, data, 4'hF, expected);
  check(err == expected_err, $sformatf(
        "%s: TAP %s 0x%03h ERROR %0d, expected %0d",
        what,
        write ? "write" : "read",
        a,
        err,
        expected_err
        ));
  check(rdata == (write ? 32'd0 : expected), $sformatf(
        "%s: TAP %s 0x%03h gave 0x%08h, expected 0x%08h",
        what,
        write ? "write" : "read",
        a,
        rdata,
        write ? 32'd0 : expected
        ));
  if (idle >= RA_MIN_IDLE)
    check(polls == 1, $sformatf("%s: %0d polls with %0d idle cycles", what, polls, idle));
endtask

// Resets
task automatic settle(input int cycles);
  repeat (cycles) @(posedge clk);
endtask

// The reset inputs start high and fall a little after time zero, so every reset
// synchronizer sees an edge, whatever state the simulator started it in
task automatic start_env();
  model_reset();
  #1ns;
  rst_n   = 1'b0;
  presetn = 1'b0;
  trst_n  = 1'b0;
  #100ns;
  rst_n   = 1'b1;
  presetn = 1'b1;
  tap_trst();
  settle(20);
endtask

task automatic finish_env();
  $display("%s: %0d passed, %0d failed", TB_NAME, passed, failed);
  if (failed != 0) $fatal(1, "%s: %0d checks failed", TB_NAME, failed);
  $finish;
endtask

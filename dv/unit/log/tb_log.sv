// Unit test of the diagnosis log behind the real lanes of one build

package tb_log_pkg;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $display("tb_log: FAIL %s", what);
      end
    end
  endfunction

  // One element as the pin monitor of the active lane follows it
  typedef struct {
    int elem;
    logic [23:0] ops;
    int nops;
    int iter;
    int count;
  } element_t;

  // One expected entry, in the order the failing reads reach the memory
  typedef struct {
    int mem;
    int elem;
    int op;
    int addr;
    int iter;
    logic [71:0] bits;
  } entry_t;

  element_t lane_elements[32][$];
  bit lane_flush[32];
  int lane_reads[32];
  logic [71:0] flip[int];
  entry_t expected[$];
  bit freed[$];

  function automatic int flip_key(int lane, int addr);
    return lane * 65536 + addr;
  endfunction
endpackage

// Word-level SRAM with read faults: a faulty address returns its word XOR a fixed mask, and
// the monitor turns every read that then differs from the last good write into an entry. A
// two-port register file reads at mem_addr with mem_ce and writes at mem_waddr with mem_we.
module tb_log_sram #(
    parameter int LANE = 0,
    parameter bit TWO_PORT = 0,
    parameter int DEPTH = 64,
    parameter int AW = 6,
    parameter int DW = 8,
    parameter int RLAT = 1,
    parameter int CE_POL = 1,
    parameter int WE_POL = 1
) (
    input logic clk,
    input logic mem_ce,
    input logic mem_we,
    input logic [AW-1:0] mem_addr,
    input logic [AW-1:0] mem_waddr,
    input logic [DW-1:0] mem_wdata,
    output logic [DW-1:0] mem_rdata
);
  import tb_log_pkg::*;
  `include "hb_defs.vh"

  logic [DW-1:0] stored[DEPTH];
  logic [DW-1:0] good[DEPTH];
  logic [DW-1:0] pending;
  bit pending_valid = 0;

  // Position in the current element
  bit in_element = 0;
  element_t current;
  int op_index;
  int address_index;
  bit second_half;

  initial begin
    for (int a = 0; a < DEPTH; a++) begin
      stored[a] = DW'($urandom());
      good[a]   = stored[a];
    end
  end

  function automatic void step();
    op_index++;
    second_half = 0;
    if (op_index > current.nops) begin
      op_index = 0;
      address_index++;
      if (address_index >= current.count) in_element = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (pending_valid) mem_rdata <= pending;
    pending_valid <= 0;
    if (lane_flush[LANE]) begin
      in_element = 0;
      lane_elements[LANE].delete();
      lane_flush[LANE] = 0;
    end
    if (mem_ce == CE_POL[0] || (TWO_PORT && mem_we == WE_POL[0])) begin
      int a;
      int kind;
      a = int'((TWO_PORT && mem_we == WE_POL[0]) ? mem_waddr : mem_addr);
      if (TWO_PORT)
        check(mem_ce != CE_POL[0] || mem_we != WE_POL[0], $sformatf(
              "lane %0d read and write in one cycle", LANE));
      check(a < DEPTH, $sformatf("lane %0d pin address %0h out of range", LANE, mem_addr));
      if (!in_element) begin
        if (lane_elements[LANE].size() == 0) begin
          check(0, $sformatf("lane %0d access with no element", LANE));
        end else begin
          current = lane_elements[LANE].pop_front();
          in_element = 1;
          op_index = 0;
          address_index = 0;
          second_half = 0;
        end
      end
      kind = int'(current.ops[3*op_index+1+:2]);
      if (mem_we == WE_POL[0]) begin
        check(kind == int'(HB_OPK_W) || (kind == int'(HB_OPK_RWC) && second_half), $sformatf(
              "lane %0d write where operation %0d is kind %0d", LANE, op_index, kind));
        stored[a] = mem_wdata;
        good[a]   = (kind == int'(HB_OPK_W)) ? mem_wdata : ~good[a];
        step();
      end else begin
        logic [DW-1:0] word;
        logic [DW-1:0] mask;
        check(kind != int'(HB_OPK_W) && !second_half, $sformatf(
              "lane %0d read where operation %0d is kind %0d", LANE, op_index, kind));
        mask = flip.exists(flip_key(LANE, a)) ? DW'(flip[flip_key(LANE, a)]) : '0;
        word = stored[a] ^ mask;
        if ((word ^ good[a]) != '0) begin
          entry_t entry;
          entry.mem  = LANE;
          entry.elem = current.elem;
          entry.op   = op_index;
          entry.addr = a;
          entry.iter = current.iter;
          entry.bits = 72'(word ^ good[a]);
          expected.push_back(entry);
          freed.push_back(0);
        end
        lane_reads[LANE]++;
        if (RLAT == 1) mem_rdata <= word;
        else begin
          pending <= word;
          pending_valid <= 1;
        end
        if (kind == int'(HB_OPK_RWC)) second_half = 1;
        else step();
      end
    end
  end
endmodule

module tb_log;
  import tb_log_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int WATCHDOG = 3_000_000;
  localparam int NM = HB_NMEM;
  localparam int DEPTH = HB_LOG_DEPTH;

  logic clk = 0;
  logic rst_n = 1;
  logic seq_bc_start = 0;
  logic seq_bc_tag = 0;
  logic seq_bc_run = 0;
  logic seq_bc_abort = 0;
  logic [HB_EL_OPS_W-1:0] seq_bc_ops = 0;
  logic [HB_EL_NOPS_W-1:0] seq_bc_nops = 0;
  logic seq_bc_dir = 0;
  logic [15:0] seq_bc_iter = 0;
  logic [HB_PROG_AW-1:0] seq_bc_elem = 0;
  logic seq_bc_log_en = 0;
  logic [NM-1:0] sched_lane_act = 0;
  logic sched_log_en = 0;
  logic sched_clr_p = 0;
  logic sched_por_tm = 1;
  bit port_errors_allowed = 0;
  int port_errors = 0;
  logic acc_win_rd = 0;
  logic acc_win_wr = 0;
  logic [HB_REG_AW-1:0] acc_win_addr = 0;
  logic [31:0] acc_win_wdata = 0;
  logic [3:0] acc_win_strb = 0;

  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  logic [NM-1:0] lane_cmp_valid_s1;
  logic [NM-1:0] lane_cmp_fail_s1;
  logic [HB_DW_SUM-1:0] lane_cmp_bits_s1;
  logic [HB_AW_SUM-1:0] lane_cmp_addr_s1;
  logic [NM*HB_EL_NOPS_W-1:0] lane_cmp_op_s1;
  logic [NM*HB_PROG_AW-1:0] lane_cmp_elem_s1;
  logic [NM*16-1:0] lane_cmp_iter_s1;
  logic [NM-1:0] lane_log_hold;
  logic [31:0] log_win_rdata;
  logic [31:0] log_status;
  logic log_wait;
  logic log_err_p;
  logic [HB_LS_COUNT_W-1:0] log_credit_free;
  logic log_credit_ret_p;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_log: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_log: watchdog");
    end
  end

  for (genvar lane = 0; lane < NM; lane++) begin : g_lane
    localparam int AW = HB_MEM_AW[16*lane+:16];
    localparam int DW = HB_MEM_WIDTH[16*lane+:16];
    localparam int AOFF = HB_MEM_AOFF[16*lane+:16];
    localparam int DOFF = HB_MEM_DOFF[16*lane+:16];

    logic mem_ce;
    logic mem_we;
    logic [AW-1:0] mem_addr;
    logic [AW-1:0] mem_waddr;
    logic [DW-1:0] mem_wdata;
    logic [DW-1:0] mem_bmask;
    logic [DW-1:0] mem_rdata;
    logic [DW-1:0] fn_rdata;
    logic window;
    logic port_err_p;
    logic fail;
    logic [HB_MS_COUNT_W-1:0] fail_count;

    hb_lane #(
        .LANE(lane)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .seq_bc_start(seq_bc_start),
        .seq_bc_tag(seq_bc_tag),
        .seq_bc_run(seq_bc_run),
        .seq_bc_abort(seq_bc_abort),
        .seq_bc_ops(seq_bc_ops),
        .seq_bc_pair({HB_PAIR_W{1'b0}}),
        .seq_bc_nops(seq_bc_nops),
        .seq_bc_dir(seq_bc_dir),
        .seq_bc_order(1'b0),
        .seq_bc_amode(HB_AMODE_ALL),
        .seq_bc_bg(HB_BG_SOLID),
        .seq_bc_hammer(16'd1),
        .seq_bc_iter(seq_bc_iter),
        .seq_bc_skip(1'b0),
        .seq_bc_elem(seq_bc_elem),
        .seq_bc_transparent(1'b0),
        .seq_bc_log_en(seq_bc_log_en),
        .seq_bc_bira_en(1'b0),
        .sched_lane_act(sched_lane_act[lane]),
        .sched_bira_defer(1'b0),
        .sched_por_tm(sched_por_tm),
        .own_req(1'b0),
        .own_gnt(1'b0),
        .sched_clr_p(sched_clr_p),
        .log_credit_free(log_credit_free),
        .log_credit_ret_p(log_credit_ret_p),
        .fn_ce(!HB_MEM_CE_POL[16*lane]),
        .fn_we(!HB_MEM_WE_POL[16*lane]),
        .fn_addr({AW{1'b0}}),
        .fn_waddr({AW{1'b0}}),
        .fn_wdata({DW{1'b0}}),
        .fn_bmask({DW{1'b0}}),
        .fn_rdata(fn_rdata),
        .mem_ce(mem_ce),
        .mem_we(mem_we),
        .mem_addr(mem_addr),
        .mem_waddr(mem_waddr),
        .mem_wdata(mem_wdata),
        .mem_bmask(mem_bmask),
        .mem_rdata(mem_rdata),
        .lane_tag(lane_tag[lane]),
        .lane_idle(lane_idle[lane]),
        .lane_window(window),
        .lane_port_err_p(port_err_p),
        .lane_fail(fail),
        .lane_fail_count(fail_count),
        .lane_cmp_valid_s1(lane_cmp_valid_s1[lane]),
        .lane_cmp_fail_s1(lane_cmp_fail_s1[lane]),
        .lane_cmp_bits_s1(lane_cmp_bits_s1[DOFF+:DW]),
        .lane_cmp_addr_s1(lane_cmp_addr_s1[AOFF+:AW]),
        .lane_cmp_op_s1(lane_cmp_op_s1[HB_EL_NOPS_W*lane+:HB_EL_NOPS_W]),
        .lane_cmp_elem_s1(lane_cmp_elem_s1[HB_PROG_AW*lane+:HB_PROG_AW]),
        .lane_cmp_iter_s1(lane_cmp_iter_s1[16*lane+:16]),
        .lane_log_hold(lane_log_hold[lane]),
        .safe_check_p(1'b0),
        .safe_restore_p(1'b0),
        .safe_check_mask({DW{1'b0}}),
        .lane_sig_valid(),
        .lane_sig_data(),
        .lane_restore_done_p(),
        .sched_spare_pass(2'd0),
        .sched_spare_clr_p(1'b0)
    );

    tb_log_sram #(
        .LANE(lane),
        .TWO_PORT(HB_MEM_PORTS[16*lane+:16] == 2),
        .DEPTH(HB_MEM_DEPTH[16*lane+:16]),
        .AW(AW),
        .DW(DW),
        .RLAT(HB_MEM_RLAT[16*lane+:16]),
        .CE_POL(HB_MEM_CE_POL[16*lane+:16]),
        .WE_POL(HB_MEM_WE_POL[16*lane+:16])
    ) u_sram (
        .clk(clk),
        .mem_ce(mem_ce),
        .mem_we(mem_we),
        .mem_addr(mem_addr),
        .mem_waddr(mem_waddr),
        .mem_wdata(mem_wdata),
        .mem_rdata(mem_rdata)
    );

    always @(posedge clk) begin
      if (rst_n && port_err_p) port_errors++;
      if (rst_n && !port_errors_allowed) check(!port_err_p, $sformatf("lane %0d port error", lane));
    end
  end

  hb_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .sched_clr_p(sched_clr_p),
      .sched_log_en(sched_log_en),
      .sched_lane_act(sched_lane_act),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_bits_s1(lane_cmp_bits_s1),
      .lane_cmp_addr_s1(lane_cmp_addr_s1),
      .lane_cmp_op_s1(lane_cmp_op_s1),
      .lane_cmp_elem_s1(lane_cmp_elem_s1),
      .lane_cmp_iter_s1(lane_cmp_iter_s1),
      .lane_log_hold(lane_log_hold),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .log_win_rdata(log_win_rdata),
      .log_status(log_status),
      .log_wait(log_wait),
      .log_err_p(log_err_p),
      .log_credit_free(log_credit_free),
      .log_credit_ret_p(log_credit_ret_p)
  );

  // Status fields
  function automatic int log_count();
    return int'(log_status[HB_LS_COUNT_LSB+:HB_LS_COUNT_W]);
  endfunction

  function automatic int log_next();
    return int'(log_status[HB_LS_NEXT_LSB+:HB_LOG_SEQ_W]);
  endfunction

  // LOG_WAIT only with every entry valid, and always when a held lane meets a full log
  int full_cycles = 0;
  int wait_high_cycles = 0;
  int err_pulses = 0;
  bit count_was_full = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(!log_wait || log_count() == DEPTH || count_was_full, $sformatf(
            "LOG_WAIT with %0d entries", log_count()));
      if (log_count() == DEPTH && (lane_log_hold & sched_lane_act) != '0) full_cycles++;
      else full_cycles = 0;
      if (full_cycles > 3) check(log_wait, "a lane is held with every entry valid, LOG_WAIT low");
      if (log_wait) wait_high_cycles++;
      if (log_err_p) err_pulses++;
      count_was_full = (log_count() == DEPTH);
    end
  end

  // Window bus, driven between clock edges
  task automatic win_read(input int addr, output logic [31:0] data);
    @(negedge clk);
    acc_win_rd   = 1;
    acc_win_addr = HB_REG_AW'(addr);
    @(negedge clk);
    acc_win_rd = 0;
    acc_win_addr = HB_REG_AW'($urandom());
    data = log_win_rdata;
  endtask

  task automatic win_write(input int addr, input logic [31:0] data, input logic [3:0] strb);
    @(negedge clk);
    acc_win_wr = 1;
    acc_win_addr = HB_REG_AW'(addr);
    acc_win_wdata = data;
    acc_win_strb = strb;
    @(negedge clk);
    acc_win_wr = 0;
    acc_win_wdata = $urandom();
    acc_win_strb = 4'($urandom());
  endtask

  function automatic int slot_address(int slot, int word);
    return int'(HB_REG_LOG) + 32 * slot + 4 * word;
  endfunction

  // Entry words as the specification lays them out
  function automatic logic [31:0] entry_word(entry_t entry, int seq, int word);
    case (word)
      0:
      return (32'(seq % 256) << HB_LOG_W0_SEQ_LSB) | (32'(entry.mem) << HB_LOG_W0_MEM_LSB) |
          (32'(entry.elem) << HB_LOG_W0_ELEM_LSB) | (32'(entry.op) << HB_LOG_W0_OP_LSB) |
          (32'd1 << HB_LOG_W0_VALID);
      1: return (32'(entry.addr) << HB_LOG_W1_ADDR_LSB) | (32'(entry.iter) << HB_LOG_W1_ITER_LSB);
      2: return entry.bits[31:0];
      3: return entry.bits[63:32];
      4: return {24'd0, entry.bits[71:64]};
      default: return 32'd0;
    endcase
  endfunction

  // The oldest expected fail that is still in the log under this SEQ
  function automatic int expected_index(int seq);
    for (int i = 0; i < expected.size(); i++) if (!freed[i] && (i % 256) == seq) return i;
    return -1;
  endfunction

  // Software: find the valid slots, check one entry word by word and free it
  int frees_done = 0;

  task automatic free_one(input bit pick_random, output int freed_seq, output int write_cycle);
    int slots[$];
    int seqs[$];
    int pick;
    int index;
    logic [31:0] word;
    freed_seq   = -1;
    write_cycle = -1;
    for (int slot = 0; slot < DEPTH; slot++) begin
      win_read(slot_address(slot, 0), word);
      if (word[HB_LOG_W0_VALID]) begin
        slots.push_back(slot);
        seqs.push_back(int'(word[HB_LOG_W0_SEQ_LSB+:HB_LOG_SEQ_W]));
      end else begin
        check(word == 0, $sformatf("free slot %0d word 0 reads %08h", slot, word));
      end
    end
    if (slots.size() == 0) return;
    pick = 0;
    if (pick_random) pick = $urandom_range(slots.size() - 1);
    else begin
      // Oldest by SEQ modulo 256, counted from NEXT
      for (int k = 1; k < slots.size(); k++) begin
        if (((seqs[k] - log_next() + 512) % 256) < ((seqs[pick] - log_next() + 512) % 256))
          pick = k;
      end
    end
    index = expected_index(seqs[pick]);
    check(index >= 0, $sformatf(
          "slot %0d holds SEQ %0d, which no fail should have", slots[pick], seqs[pick]));
    if (index >= 0) begin
      for (int w = 0; w < HB_LOG_WORDS; w++) begin
        logic [31:0] want;
        win_read(slot_address(slots[pick], w), word);
        want = entry_word(expected[index], index, w);
        check(word == want, $sformatf(
              "fail %0d in slot %0d word %0d reads %08h, expected %08h",
              index,
              slots[pick],
              w,
              word,
              want
              ));
      end
      freed[index] = 1;
    end
    win_write(int'(HB_REG_LOG_FREE), {24'($urandom()), 8'(seqs[pick])}, 4'b0001 | 4'($urandom()));
    write_cycle = cycle;
    freed_seq   = seqs[pick];
    frees_done++;
  endtask

  // Service policies: 0 frees soon after each fail in random order, 1 waits for LOG_WAIT
  // and times the release, 2 frees nothing
  bit software_stop = 0;

  task automatic software(int policy, int active_lane);
    while (!software_stop || (policy != 2 && log_count() != 0)) begin
      int freed_seq;
      int write_cycle;
      if (policy == 0) begin
        repeat ($urandom_range(40)) @(negedge clk);
        if (log_count() != 0) free_one(1, freed_seq, write_cycle);
        else @(negedge clk);
      end else if (policy == 1) begin
        if (log_wait) begin
          int reads_before;
          int fall;
          int resume;
          repeat ($urandom_range(20)) @(negedge clk);
          free_one(0, freed_seq, write_cycle);
          reads_before = lane_reads[active_lane];
          fall = -1;
          resume = -1;
          while (cycle - write_cycle <= 24 && !software_stop) begin
            if (fall < 0 && !log_wait) fall = cycle - write_cycle;
            if (resume < 0 && lane_reads[active_lane] != reads_before) resume = cycle - write_cycle;
            @(negedge clk);
          end
          if (!software_stop) begin
            check(fall >= 0 && fall <= 8, $sformatf("LOG_WAIT fell %0d cycles after the free", fall
                  ));
            check(resume >= 0 && resume <= 16, $sformatf(
                  "held read issued %0d cycles after the free", resume));
          end
        end else if (software_stop && log_count() != 0) begin
          free_one(1, freed_seq, write_cycle);
        end else begin
          @(negedge clk);
        end
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // Sequencer stand-in for one session of one lane
  localparam logic [2:0] W0 = {HB_OPK_W, 1'b0};
  localparam logic [2:0] W1 = {HB_OPK_W, 1'b1};
  localparam logic [2:0] R0 = {HB_OPK_R, 1'b0};
  localparam logic [2:0] R1 = {HB_OPK_R, 1'b1};
  localparam logic [2:0] RWC0 = {HB_OPK_RWC, 1'b0};

  typedef struct {
    logic [23:0] ops;
    int nops;
    bit dir;
  } step_t;

  step_t steps[$];

  function automatic step_t make_step(bit dir, int nops, logic [2:0] op0, logic [2:0] op1 = 0,
                                      logic [2:0] op2 = 0);
    step_t step;
    step.dir  = dir;
    step.ops  = {15'd0, op2, op1, op0};
    step.nops = nops;
    return step;
  endfunction

  task automatic march_cm();
    steps.delete();
    steps.push_back(make_step(0, 0, W0));
    steps.push_back(make_step(0, 1, R0, W1));
    steps.push_back(make_step(0, 1, R1, W0));
    steps.push_back(make_step(1, 1, R0, W1));
    steps.push_back(make_step(1, 1, R1, W0));
    steps.push_back(make_step(0, 0, R0));
  endtask

  task automatic march_rwc();
    steps.delete();
    steps.push_back(make_step(0, 0, W0));
    steps.push_back(make_step(0, 1, RWC0, R1));
    steps.push_back(make_step(1, 2, R1, W0, R0));
  endtask

  int session_cycles;

  task automatic session(int lane, bit log_en, int abort_at_wait = -1);
    int first;
    int waited;
    @(negedge clk);
    sched_lane_act = NM'(1) << lane;
    sched_log_en   = log_en;
    seq_bc_log_en  = log_en;
    repeat (4) @(negedge clk);
    first  = cycle;
    waited = 0;
    for (int e = 0; e < steps.size(); e++) begin
      element_t element;
      element.elem  = e;
      element.ops   = steps[e].ops;
      element.nops  = steps[e].nops;
      element.iter  = $urandom_range(65535);
      element.count = HB_MEM_DEPTH[16*lane+:16];
      if (!seq_bc_abort) lane_elements[lane].push_back(element);
      seq_bc_tag   = !seq_bc_tag;
      seq_bc_ops   = steps[e].ops;
      seq_bc_nops  = HB_EL_NOPS_W'(steps[e].nops);
      seq_bc_dir   = steps[e].dir;
      seq_bc_iter  = 16'(element.iter);
      seq_bc_elem  = HB_PROG_AW'(e);
      seq_bc_start = 1;
      seq_bc_run   = 1;
      @(negedge clk);
      seq_bc_start = 0;
      seq_bc_ops   = 24'($urandom());
      seq_bc_nops  = 3'($urandom());
      seq_bc_dir   = 1'($urandom());
      seq_bc_iter  = 16'($urandom());
      seq_bc_elem  = 6'($urandom());
      while (lane_tag[lane] != seq_bc_tag) begin
        if (log_wait) waited++;
        if (abort_at_wait >= 0 && waited > abort_at_wait) seq_bc_abort = 1;
        @(negedge clk);
      end
      @(negedge clk);
    end
    while (!(&lane_idle)) @(negedge clk);
    session_cycles = cycle - first;
    seq_bc_run = 0;
    seq_bc_abort = 0;
    if (abort_at_wait >= 0) lane_flush[lane] = 1;
    repeat (6) @(negedge clk);
  endtask

  task automatic start_run();
    @(negedge clk);
    sched_clr_p = 1;
    @(negedge clk);
    sched_clr_p = 0;
    expected.delete();
    freed.delete();
  endtask

  // Faults on a few addresses of one lane, or on all of them
  task automatic place_faults(int lane, int count);
    int depth;
    int width;
    flip.delete();
    depth = HB_MEM_DEPTH[16*lane+:16];
    width = HB_MEM_WIDTH[16*lane+:16];
    for (int k = 0; k < ((count < 0) ? depth : count); k++) begin
      logic [71:0] mask;
      int a;
      a = (count < 0) ? k : $urandom_range(depth - 1);
      mask = {$urandom(), $urandom(), $urandom()};
      mask = mask & ((72'd1 << width) - 1);
      if (mask == 0) mask = 72'd1 << $urandom_range(width - 1);
      flip[flip_key(lane, a)] = mask;
    end
  endtask

  // Smallest memory with this read latency and these stages
  function automatic int pick_lane(int rlat, int stages);
    int best;
    best = -1;
    for (int lane = 0; lane < NM; lane++) begin
      if (HB_MEM_RLAT[16*lane+:16] == rlat && HB_MEM_STAGES[16*lane+:16] == stages &&
          (best < 0 || HB_MEM_DEPTH[16*lane+:16] < HB_MEM_DEPTH[16*best+:16]))
        best = lane;
    end
    return best;
  endfunction

  task automatic expect_all_freed(string what);
    int missing;
    missing = 0;
    foreach (freed[i]) if (!freed[i]) missing++;
    check(missing == 0, $sformatf(
          "%s: %0d of %0d fails never seen in the log", what, missing, expected.size()));
    check(log_count() == 0, $sformatf("%s: %0d entries left", what, log_count()));
    check(log_next() == expected.size() % 256, $sformatf(
          "%s: NEXT %0d after %0d fails", what, log_next(), expected.size()));
  endtask

  task automatic logged_run(int lane, int faults, int policy, string what);
    start_run();
    place_faults(lane, faults);
    software_stop = 0;
    fork
      software(policy, lane);
      begin
        session(lane, 1);
        software_stop = 1;
      end
    join
    $display("tb_log: %s, %0d fails, LOG_WAIT high for %0d cycles so far", what, expected.size(),
             wait_high_cycles);
    check(expected.size() > 0, $sformatf("%s: no fail was injected", what));
    expect_all_freed(what);
  endtask

  initial begin
    int slow_lane;
    int mid_lane;
    int fast_lane;
    int other_lane;
    int clean_cycles;
    int err_before;
    int entries_before;
    logic [31:0] word;

    slow_lane = pick_lane(2, 2);
    mid_lane  = pick_lane(1, 2);
    fast_lane = pick_lane(1, 0);
    if (fast_lane < 0) fast_lane = pick_lane(1, 1);
    other_lane = pick_lane(2, 0);
    if (other_lane < 0) other_lane = mid_lane;
    $display("tb_log: lanes %0d (L2, 2 stages), %0d, %0d and %0d, %0d entries", slow_lane,
             mid_lane, fast_lane, other_lane, DEPTH);

    // Reset falls after time zero so that it has an edge. Held low from the start, it would
    // act only at the first clock edge, where the pin monitors still see the lanes' random
    // start state as an access.
    #1 rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    // Empty after reset
    check(log_status == 0, $sformatf("LOG_STATUS %08h after reset", log_status));
    for (int slot = 0; slot < DEPTH; slot++) begin
      for (int w = 0; w < HB_LOG_WORDS; w++) begin
        win_read(slot_address(slot, w), word);
        check(word == 0, $sformatf("slot %0d word %0d reads %08h after reset", slot, w, word));
      end
    end
    check(err_pulses == 0, $sformatf(
          "%0d ERR.LOG pulses after reset, with no LOG_FREE write", err_pulses));

    // Logging without fails costs no cycle, at the longest read loop too
    march_cm();
    flip.delete();
    for (int pass = 0; pass < 2; pass++) begin
      int lane;
      lane = (pass == 0) ? slow_lane : mid_lane;
      start_run();
      session(lane, 0);
      clean_cycles = session_cycles;
      session(lane, 1);
      $display("tb_log: March C- on lane %0d, %0d cycles without the log, %0d with it", lane,
               clean_cycles, session_cycles);
      check(session_cycles == clean_cycles, $sformatf(
            "March C- on lane %0d takes %0d cycles logged, %0d without",
            lane,
            session_cycles,
            clean_cycles
            ));
      check(log_status == 0, $sformatf("LOG_STATUS %08h after clean runs", log_status));
    end

    // A run without LOG_EN writes nothing
    start_run();
    place_faults(fast_lane, 5);
    session(fast_lane, 0);
    check(log_count() == 0 && log_next() == 0, $sformatf(
          "unlogged run left LOG_STATUS %08h", log_status));

    // Every fail in order with random free timing and order
    march_cm();
    logged_run(slow_lane, 12, 0, "March C- with prompt frees");
    march_rwc();
    logged_run(other_lane, 10, 0, "RWC program with prompt frees");

    // Stop before a read with every entry taken, resume within the bounds
    march_cm();
    wait_high_cycles = 0;
    logged_run(slow_lane, 9, 1, "March C- freed at LOG_WAIT");
    check(wait_high_cycles > 0, "LOG_WAIT never rose");
    march_rwc();
    logged_run(other_lane, 6, 1, "RWC program freed at LOG_WAIT");

    // SEQ wraps at 256
    march_cm();
    logged_run(fast_lane, -1, 0, "every address faulty");
    check(expected.size() > 256, $sformatf("only %0d fails for the wrap", expected.size()));

    // Entries stay across sessions, and the next lane starts with the free ones only
    start_run();
    place_faults(mid_lane, 1);
    march_cm();
    session(mid_lane, 1);
    entries_before = log_count();
    check(entries_before > 0 && entries_before < DEPTH, $sformatf(
          "%0d entries after the first session", entries_before));
    place_faults(slow_lane, 7);
    software_stop = 0;
    fork
      software(0, slow_lane);
      begin
        session(slow_lane, 1);
        software_stop = 1;
      end
    join
    expect_all_freed("two sessions");

    // A free that names no valid entry sets ERR.LOG and changes nothing
    start_run();
    place_faults(mid_lane, 1);
    session(mid_lane, 1);
    entries_before = log_count();
    err_before = err_pulses;
    win_write(int'(HB_REG_LOG_FREE), 32'(entries_before + 7), 4'b0001);
    repeat (6) @(negedge clk);
    check(err_pulses == err_before + 1, $sformatf(
          "bad free gave %0d ERR.LOG pulses", err_pulses - err_before));
    check(log_count() == entries_before, "bad free changed the log");

    // Byte 0 disabled: no free and no error
    err_before = err_pulses;
    win_write(int'(HB_REG_LOG_FREE), 32'd0, 4'b1110);
    repeat (6) @(negedge clk);
    check(err_pulses == err_before && log_count() == entries_before,
          "LOG_FREE without byte 0 acted");

    // A good free gives no error
    err_before = err_pulses;
    win_write(int'(HB_REG_LOG_FREE), 32'd0, 4'b0001);
    repeat (6) @(negedge clk);
    check(err_pulses == err_before && log_count() == entries_before - 1, $sformatf(
          "good free: %0d errors, %0d entries", err_pulses - err_before, log_count()));

    // START empties the log and NEXT starts again at 0
    check(log_count() > 0, "nothing left to empty");
    start_run();
    @(negedge clk);
    check(log_status == 0, $sformatf("LOG_STATUS %08h after START", log_status));
    for (int slot = 0; slot < DEPTH; slot++) begin
      win_read(slot_address(slot, 0), word);
      check(word == 0, $sformatf("slot %0d reads %08h after START", slot, word));
    end
    march_cm();
    logged_run(mid_lane, 3, 0, "run after START");

    // Abort while waiting ends the session and keeps the entries
    start_run();
    place_faults(slow_lane, 20);
    software_stop = 0;
    march_cm();
    session(slow_lane, 1, 20);
    check(log_count() == DEPTH, $sformatf("%0d entries after the abort", log_count()));
    check(!log_wait, "LOG_WAIT still high after the abort");
    check((lane_log_hold & sched_lane_act) == '0, "lane still held after the abort");
    software_stop = 1;
    software(1, slow_lane);
    check(log_count() == 0, "entries left after the abort");
    check(expected.size() == DEPTH, $sformatf(
          "%0d fails reached the memory before the abort", expected.size()));
    for (int i = 0; i < DEPTH; i++)
    check(freed[i], $sformatf("fail %0d not logged before the abort", i));

    // Reads dropped at a port outside test mode give their credits back, so the lane runs on
    start_run();
    place_faults(mid_lane, 4);
    @(negedge clk);
    sched_por_tm = 0;
    port_errors_allowed = 1;
    port_errors = 0;
    session(mid_lane, 1);
    lane_flush[mid_lane] = 1;
    check(
        port_errors == 10 * HB_MEM_DEPTH[16*mid_lane+:16], $sformatf(
        "%0d operations dropped, March C- has %0d", port_errors, 10 * HB_MEM_DEPTH[16*mid_lane+:16]
        ));
    check(log_count() == 0 && expected.size() == 0, "dropped reads reached the log");
    @(negedge clk);
    sched_por_tm = 1;
    port_errors_allowed = 0;

    repeat (5) @(negedge clk);
    $display("tb_log: %0d frees", frees_done);
    $display("tb_log: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_log failed");
    $finish;
  end
endmodule

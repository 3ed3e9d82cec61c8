// Unit test of hb_port over port types, stages, read latencies and strobe polarities

package tb_port_pkg;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int reads_checked = 0;
  int complement_writes = 0;
  int port_errors = 0;
  int pairs_checked = 0;
  int read_drops = 0;
  int write_drops = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $display("tb_port: FAIL %s", what);
      end
    end
  endfunction
endpackage

// One port with its SRAM, a functional master and a BIST driver. A two-port register file
// reads at mem_addr and writes at mem_waddr in the same cycle, the read seeing the word from
// before the write, and the driver then also issues pairs of a read and a write of two words.
module tb_port_unit #(
    parameter int TWO_PORT = 0,
    parameter int STAGES = 0,
    parameter int RLAT = 1,
    parameter int CE_POL = 1,
    parameter int WE_POL = 1,
    parameter int MASK_POL = 1
) (
    input logic clk,
    input logic rst_n,
    input logic sched_por_tm,
    input logic own_req,
    input logic own_gnt,
    input logic bist_on,
    input int cycle
);
  import tb_port_pkg::*;

  localparam int AW = 6;
  localparam int DW = 12;
  localparam int DEPTH = 1 << AW;
  string NAME;
  initial
    NAME = $sformatf(
        "%0dP S%0d L%0d pol %0d%0d%0d", TWO_PORT + 1, STAGES, RLAT, CE_POL, WE_POL, MASK_POL
    );

  // Operation kinds of the BIST driver
  localparam int OP_NONE = 0;
  localparam int OP_W = 1;
  localparam int OP_R = 2;
  localparam int OP_CW = 3;
  localparam int OP_PAIR = 4;

  logic valid_s1 = 0;
  logic rd_s1 = 0;
  logic wr_s1 = 0;
  logic cw_s1 = 0;
  logic [AW-1:0] addr_s1 = 0;
  logic [AW-1:0] waddr_s1 = 0;
  logic [DW-1:0] data_s1 = 0;
  logic [DW-1:0] wdata_s1 = 0;
  logic fn_ce = 0;
  logic fn_we = 0;
  logic [AW-1:0] fn_addr = 0;
  logic [AW-1:0] fn_waddr = 0;
  logic [DW-1:0] fn_wdata = 0;
  logic [DW-1:0] fn_bmask = 0;
  logic [DW-1:0] fn_rdata;
  logic mem_ce;
  logic mem_we;
  logic [AW-1:0] mem_addr;
  logic [AW-1:0] mem_waddr;
  logic [DW-1:0] mem_wdata;
  logic [DW-1:0] mem_bmask;
  logic [DW-1:0] mem_rdata = 0;
  logic lane_window;
  logic lane_port_err_p;
  logic ret_valid;
  logic [DW-1:0] ret_rdata;
  logic [DW-1:0] ret_expect;
  logic port_busy;

  hb_port #(
      .AW(AW),
      .DW(DW),
      .STAGES(STAGES),
      .RLAT(RLAT),
      .CE_POL(CE_POL),
      .WE_POL(WE_POL),
      .MASK_POL(MASK_POL),
      .TWO_PORT(TWO_PORT)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .agen_valid_s1(valid_s1),
      .agen_rd_s1(rd_s1),
      .agen_wr_s1(wr_s1),
      .agen_cw_s1(cw_s1),
      .agen_addr_s1(addr_s1),
      .agen_waddr_s1(waddr_s1),
      .dgen_data_s1(data_s1),
      .dgen_wdata_s1(wdata_s1),
      .sched_por_tm(sched_por_tm),
      .own_req(own_req),
      .own_gnt(own_gnt),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr(fn_addr),
      .fn_waddr(fn_waddr),
      .fn_wdata(fn_wdata),
      .fn_bmask(fn_bmask),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_waddr(mem_waddr),
      .mem_wdata(mem_wdata),
      .mem_bmask(mem_bmask),
      .mem_rdata(mem_rdata),
      .lane_window(lane_window),
      .lane_port_err_p(lane_port_err_p),
      .port_ret_valid(ret_valid),
      .port_ret_rdata(ret_rdata),
      .port_ret_expect(ret_expect),
      .port_busy(port_busy)
  );

  // SRAM at its pins
  logic [DW-1:0] array[DEPTH];
  logic [DW-1:0] read_pending;
  bit read_pending_valid = 0;

  initial foreach (array[i]) array[i] = DW'($urandom());

  always @(posedge clk) begin
    bit read;
    bit write;
    logic [AW-1:0] write_addr;
    if (TWO_PORT != 0) begin
      read = mem_ce == CE_POL[0];
      write = mem_we == WE_POL[0];
      write_addr = mem_waddr;
    end else begin
      read = mem_ce == CE_POL[0] && mem_we != WE_POL[0];
      write = mem_ce == CE_POL[0] && mem_we == WE_POL[0];
      write_addr = mem_addr;
    end
    if (read_pending_valid) mem_rdata <= read_pending;
    read_pending_valid <= 0;
    if (read && RLAT == 1) begin
      mem_rdata <= array[mem_addr];
    end else if (read) begin
      read_pending <= array[mem_addr];
      read_pending_valid <= 1;
    end
    if (write) begin
      for (int b = 0; b < DW; b++) if (mem_bmask[b] == MASK_POL[0]) array[write_addr][b] <= mem_wdata[b];
    end
  end

  // Functional master: random traffic in every cycle, test mode or not
  always @(negedge clk) begin
    fn_ce <= 1'($urandom());
    fn_we <= 1'($urandom());
    fn_addr <= AW'($urandom());
    fn_waddr <= AW'($urandom());
    fn_wdata <= DW'($urandom());
    fn_bmask <= DW'($urandom());
  end

  // BIST driver: writes, reads, read-then-complement-writes and on a two-port memory pairs
  // at random. The write port's address and word always differ from the read port's, so a
  // port that takes the wrong one fails. A complement-write goes to the address of its read.
  int rwc_left = 0;
  logic [AW-1:0] rwc_addr;
  always @(negedge clk) begin
    valid_s1 <= 0;
    rd_s1 <= 0;
    wr_s1 <= 0;
    cw_s1 <= 0;
    if (rwc_left > 0) begin
      rwc_left <= rwc_left - 1;
      if (rwc_left == 1) begin
        valid_s1 <= 1;
        cw_s1 <= 1;
        addr_s1 <= rwc_addr;
        waddr_s1 <= rwc_addr;
      end
    end else if (bist_on && $urandom_range(3, 0) != 0) begin
      int pick;
      logic [AW-1:0] addr;
      logic [AW-1:0] waddr;
      pick  = $urandom_range((TWO_PORT != 0) ? 3 : 2, 0);
      addr  = AW'($urandom());
      waddr = AW'($urandom());
      if (waddr == addr) waddr = addr + 1'b1;
      valid_s1 <= 1;
      data_s1 <= DW'($urandom());
      wdata_s1 <= DW'($urandom());
      addr_s1 <= addr;
      waddr_s1 <= waddr;
      if (pick == 0 || pick == 3) wr_s1 <= 1;
      if (pick != 0) rd_s1 <= 1;
      if (pick == 2) begin
        rwc_left <= RLAT;
        rwc_addr <= addr;
      end
    end
  end

  // Reference: window flag, memory contents and read returns
  typedef struct {
    int due;
    int kind;
    logic [AW-1:0] addr;
    logic [AW-1:0] waddr;
    logic [DW-1:0] data;
    logic [DW-1:0] wdata;
  } pin_op_t;

  typedef struct {
    int due;
    logic [DW-1:0] rdata;
    logic [DW-1:0] expected;
  } ret_t;

  pin_op_t pin_queue[$];
  ret_t ret_queue[$];
  logic [DW-1:0] shadow[DEPTH];
  logic [DW-1:0] last_read;
  bit window = 0;
  bit shadow_ready = 0;

  always @(posedge clk) begin
    bit test_mode;
    test_mode = sched_por_tm || (window && own_req);

    // The first edge applies the asynchronous reset, so checks start after it
    if (!shadow_ready) begin
      foreach (shadow[i]) shadow[i] = array[i];
      shadow_ready = 1;
    end else begin
      check_cycle(test_mode);
    end
    window = rst_n && own_req && (window || own_gnt);
  end

  task automatic check_cycle(bit test_mode);

    // Contents after the previous edge
    for (int i = 0; i < DEPTH; i++) begin
      if (array[i] !== shadow[i]) begin
        check(0, $sformatf("%s word %0d is %h, expected %h at cycle %0d", NAME, i, array[i],
                           shadow[i], cycle));
        shadow[i] = array[i];
      end
    end

    // Pins and flags of this cycle
    check(fn_rdata === mem_rdata, {NAME, " fn_rdata copy"});
    check(lane_window === (window && own_req), $sformatf("%s window flag at cycle %0d", NAME, cycle));
    if (TWO_PORT == 0) check(mem_waddr === '0, {NAME, " write address of a single-port memory"});
    if (!test_mode) begin
      check(mem_ce === fn_ce && mem_we === fn_we && mem_addr === fn_addr &&
                mem_wdata === fn_wdata && mem_bmask === fn_bmask &&
                (TWO_PORT == 0 || mem_waddr === fn_waddr),
            $sformatf("%s pass-through at cycle %0d", NAME, cycle));
      if (TWO_PORT != 0 && fn_we == WE_POL[0]) begin
        for (int b = 0; b < DW; b++) if (fn_bmask[b] == MASK_POL[0]) shadow[fn_waddr][b] = fn_wdata[b];
      end else if (TWO_PORT == 0 && fn_ce == CE_POL[0] && fn_we == WE_POL[0]) begin
        for (int b = 0; b < DW; b++) if (fn_bmask[b] == MASK_POL[0]) shadow[fn_addr][b] = fn_wdata[b];
      end
    end else begin
      check(mem_bmask === {DW{MASK_POL[0]}}, {NAME, " BIST mask"});
    end

    // Operations reaching the pins
    if (valid_s1 && rst_n) begin
      pin_op_t op;
      op.due = cycle + STAGES;
      op.kind = (rd_s1 && wr_s1) ? OP_PAIR : (wr_s1 ? OP_W : (rd_s1 ? OP_R : OP_CW));
      op.addr = addr_s1;
      op.waddr = (TWO_PORT != 0) ? waddr_s1 : addr_s1;
      op.data = data_s1;
      op.wdata = (TWO_PORT != 0) ? wdata_s1 : data_s1;
      pin_queue.push_back(op);
    end
    if (pin_queue.size() != 0 && pin_queue[0].due == cycle) begin
      pin_op_t op;
      bit reads;
      bit writes;
      op = pin_queue.pop_front();
      reads = op.kind == OP_R || op.kind == OP_PAIR;
      writes = op.kind != OP_R;
      if (!test_mode) begin
        check(lane_port_err_p === 1'b1, $sformatf("%s port error at cycle %0d", NAME, cycle));
        port_errors++;
        if (TWO_PORT != 0 && reads) read_drops++;
        if (TWO_PORT != 0 && writes) write_drops++;
      end else if (TWO_PORT != 0) begin
        check(lane_port_err_p === 1'b0 && mem_ce === (reads ? CE_POL[0] : !CE_POL[0]) &&
                  mem_we === (writes ? WE_POL[0] : !WE_POL[0]) &&
                  (!reads || mem_addr === op.addr) && (!writes || mem_waddr === op.waddr),
              $sformatf("%s operation pins at cycle %0d", NAME, cycle));
        if (reads) begin
          ret_t ret;
          ret.due = cycle + RLAT + STAGES;
          ret.rdata = shadow[op.addr];
          ret.expected = op.data;
          last_read = shadow[op.addr];
          ret_queue.push_back(ret);
        end
        if (op.kind == OP_CW) begin
          check(mem_wdata === ~last_read && mem_waddr === op.addr,
                $sformatf("%s complement-write at cycle %0d", NAME, cycle));
          shadow[op.waddr] = ~last_read;
          complement_writes++;
        end else if (writes) begin
          check(mem_wdata === op.wdata, $sformatf("%s write data at cycle %0d", NAME, cycle));
          shadow[op.waddr] = op.wdata;
        end
        if (op.kind == OP_PAIR) pairs_checked++;
      end else begin
        check(lane_port_err_p === 1'b0 && mem_ce === CE_POL[0] && mem_addr === op.addr &&
                  mem_we === ((op.kind == OP_R) ? !WE_POL[0] : WE_POL[0]),
              $sformatf("%s operation pins at cycle %0d", NAME, cycle));
        if (op.kind == OP_W) begin
          check(mem_wdata === op.data, {NAME, " write data"});
          shadow[op.addr] = op.data;
        end else if (op.kind == OP_CW) begin
          check(mem_wdata === ~last_read, {NAME, " complement-write data"});
          shadow[op.addr] = ~last_read;
          complement_writes++;
        end else begin
          ret_t ret;
          ret.due = cycle + RLAT + STAGES;
          ret.rdata = shadow[op.addr];
          ret.expected = op.data;
          last_read = shadow[op.addr];
          ret_queue.push_back(ret);
        end
      end
    end else begin
      check(lane_port_err_p === 1'b0, $sformatf("%s stray port error at cycle %0d", NAME, cycle));
      if (test_mode) check(mem_ce === !CE_POL[0], $sformatf("%s idle chip enable", NAME));
      if (test_mode && TWO_PORT != 0) check(mem_we === !WE_POL[0], $sformatf("%s idle write enable", NAME));
    end

    // Read returns
    if (ret_queue.size() != 0 && ret_queue[0].due == cycle) begin
      ret_t ret;
      ret = ret_queue.pop_front();
      check(ret_valid === 1'b1 && ret_rdata === ret.rdata && ret_expect === ret.expected,
            $sformatf("%s read return at cycle %0d", NAME, cycle));
      reads_checked++;
    end else begin
      check(ret_valid === 1'b0, $sformatf("%s stray read return at cycle %0d", NAME, cycle));
    end
  endtask
endmodule

module tb_port;
  import tb_port_pkg::*;

  localparam int WATCHDOG = 20_000;

  logic clk = 0;
  logic rst_n = 0;
  logic sched_por_tm = 0;
  logic own_req = 0;
  logic own_gnt = 0;
  logic bist_on = 0;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_port: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_port: watchdog");
    end
  end

  // Both port types at every stage count and latency, each with the two strobe polarity sets
  for (genvar ports = 1; ports <= 2; ports++) begin : g_ports
    for (genvar stages = 0; stages <= 2; stages++) begin : g_stages
      for (genvar rlat = 1; rlat <= 2; rlat++) begin : g_rlat
        for (genvar pol = 0; pol < 2; pol++) begin : g_pol
          tb_port_unit #(
              .TWO_PORT(ports - 1),
              .STAGES(stages),
              .RLAT(rlat),
              .CE_POL(pol),
              .WE_POL(1 - pol),
              .MASK_POL(pol)
          ) u_unit (
              .clk(clk),
              .rst_n(rst_n),
              .sched_por_tm(sched_por_tm),
              .own_req(own_req),
              .own_gnt(own_gnt),
              .bist_on(bist_on),
              .cycle(cycle)
          );
        end
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Long enough for the deepest pipeline to drain
  task automatic bist_burst(int cycles);
    bist_on = 1;
    idle(cycles);
    bist_on = 0;
    idle(12);
  endtask

  initial begin
    idle(6);
    rst_n = 1;
    idle(40);

    // Power-on test mode
    sched_por_tm = 1;
    idle(2);
    bist_burst(600);
    sched_por_tm = 0;
    idle(40);

    // Operations outside test mode are dropped
    bist_burst(80);
    idle(20);

    // Window: request, grant, test, release
    own_req = 1;
    idle(5);
    own_gnt = 1;
    idle(3);
    bist_burst(600);
    own_req = 0;
    idle(1);
    own_gnt = 0;
    idle(30);

    // Early release: grant drops first, the window holds until the request falls
    own_req = 1;
    idle(4);
    own_gnt = 1;
    idle(3);
    bist_burst(100);
    own_gnt = 0;
    bist_burst(100);
    own_req = 0;
    idle(30);

    // A grant while the request is low opens nothing
    own_gnt = 1;
    idle(4);
    own_gnt = 0;
    idle(4);

    // A one-cycle grant is enough
    own_req = 1;
    idle(3);
    own_gnt = 1;
    idle(1);
    own_gnt = 0;
    idle(2);
    bist_burst(200);
    own_req = 0;
    idle(30);

    check(reads_checked > 2000, $sformatf("read returns seen: %0d", reads_checked));
    check(complement_writes > 400, $sformatf("complement-writes seen: %0d", complement_writes));
    check(port_errors > 200, $sformatf("port errors seen: %0d", port_errors));
    check(pairs_checked > 500, $sformatf("pairs seen: %0d", pairs_checked));
    check(read_drops > 50 && write_drops > 50, $sformatf(
          "dropped two-port operations seen: %0d on the read port, %0d on the write port",
          read_drops,
          write_drops
          ));
    $display(
        "tb_port: %0d reads, %0d complement-writes, %0d pairs, %0d port errors (%0d two-port reads, %0d two-port writes)",
        reads_checked, complement_writes, pairs_checked, port_errors, read_drops, write_drops);
    $display("tb_port: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_port failed");
    $finish;
  end
endmodule

// Procedure II through the lanes of four 256-word by 16-bit memories (DR-3)

`include "tb_lane_env.svh"

module tb_lane_npsf;
  import tb_lane_env_pkg::*;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int WATCHDOG = 400_000;
  localparam int NM = HB_NMEM;

  logic clk = 0;
  logic rst_n = 0;
  logic [NM-1:0] sched_lane_act = 0;
  logic sched_por_tm = 0;
  logic [NM-1:0] own_req = 0;
  logic [NM-1:0] own_gnt = 0;
  logic [NM-1:0] lane_tag;
  logic [NM-1:0] lane_idle;
  logic [NM-1:0] lane_window;
  logic [NM-1:0] lane_port_err_p;
  logic [NM-1:0] lane_fail;
  logic [NM*HB_MS_COUNT_W-1:0] lane_fail_count;
  int cycle = 0;
  int port_error_cycles = 0;

  always #5 clk = !clk;

  tb_lane_seq #(
      .NM(NM)
  ) sequencer (
      .clk(clk),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_lane_npsf: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_lane_npsf: watchdog");
    end
    if (rst_n && lane_port_err_p != 0) port_error_cycles++;
  end

  for (genvar lane = 0; lane < NM; lane++) begin : g_lane
    localparam int AW = HB_MEM_AW[16*lane+:16];
    localparam int DW = HB_MEM_WIDTH[16*lane+:16];

    logic mem_ce;
    logic mem_we;
    logic [AW-1:0] mem_addr;
    logic [AW-1:0] mem_waddr;
    logic [DW-1:0] mem_wdata;
    logic [DW-1:0] mem_bmask;
    logic [DW-1:0] mem_rdata;
    logic [DW-1:0] fn_rdata;

    hb_lane #(
        .LANE(lane)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .seq_bc_start(sequencer.seq_bc_start),
        .seq_bc_tag(sequencer.seq_bc_tag),
        .seq_bc_run(sequencer.seq_bc_run),
        .seq_bc_abort(1'b0),
        .seq_bc_ops(sequencer.seq_bc_ops),
        .seq_bc_pair(sequencer.seq_bc_pair),
        .seq_bc_nops(sequencer.seq_bc_nops),
        .seq_bc_dir(sequencer.seq_bc_dir),
        .seq_bc_order(sequencer.seq_bc_order),
        .seq_bc_amode(sequencer.seq_bc_amode),
        .seq_bc_bg(sequencer.seq_bc_bg),
        .seq_bc_hammer(sequencer.seq_bc_hammer),
        .seq_bc_iter(sequencer.seq_bc_iter),
        .seq_bc_skip(1'b0),
        .seq_bc_elem(sequencer.seq_bc_elem),
        .seq_bc_transparent(1'b0),
        .seq_bc_log_en(1'b0),
        .seq_bc_bira_en(1'b0),
        .sched_lane_act(sched_lane_act[lane]),
        .sched_bira_defer(1'b0),
        .sched_por_tm(sched_por_tm),
        .own_req(own_req[lane]),
        .own_gnt(own_gnt[lane]),
        .sched_clr_p(sequencer.sched_clr_p),
        .log_credit_free('0),
        .log_credit_ret_p(1'b0),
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
        .lane_window(lane_window[lane]),
        .lane_port_err_p(lane_port_err_p[lane]),
        .lane_fail(lane_fail[lane]),
        .lane_fail_count(lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W]),
        .sched_spare_pass(2'd0),
        .sched_spare_clr_p(1'b0)
    );

    tb_lane_sram #(
        .LANE(lane),
        .TWO_PORT(HB_MEM_PORTS[16*lane+:16] == 2),
        .ROWS(HB_MEM_ROWS[16*lane+:16]),
        .CMUX(HB_MEM_CMUX[16*lane+:16]),
        .AW(AW),
        .DW(DW),
        .RLAT(HB_MEM_RLAT[16*lane+:16]),
        .CE_POL(HB_MEM_CE_POL[16*lane+:16]),
        .WE_POL(HB_MEM_WE_POL[16*lane+:16]),
        .MASK_POL(HB_MEM_MASK_POL[16*lane+:16]),
        .LAYOUT(HB_MEM_LAYOUT[16*lane+:16]),
        .TWIST(HB_MEM_TWIST[16*lane+:16]),
        .APERM(HB_MEM_APERM[64*lane+:64]),
        .AINV(HB_MEM_AINV[16*lane+:16]),
        .STRICT(0),
        .RECORD(1)
    ) u_sram (
        .clk(clk),
        .mem_ce(mem_ce),
        .mem_we(mem_we),
        .mem_addr(mem_addr),
        .mem_waddr(mem_waddr),
        .mem_wdata(mem_wdata),
        .mem_bmask(mem_bmask),
        .mem_rdata(mem_rdata)
    );
  end

  // One element as the sequencer sends it, then the barrier
  task automatic element(logic [23:0] ops, int nops, int bg, int iter, int index);
    sequencer.start(ops, nops, 0, 0, HB_AMODE_ALL, bg, 1, iter, '0, index,
                    sequencer.SCRAMBLE_OPS | sequencer.SCRAMBLE_BG | sequencer.SCRAMBLE_ITER);
    sequencer.barrier();
  endtask

  // Every cell holds its pattern value with the base cells at 0
  task automatic check_patterns(int set, int iter);
    g_lane[0].u_sram.check_array(HB_BG_NPSF_A + set, iter, 0);
    g_lane[1].u_sram.check_array(HB_BG_NPSF_A + set, iter, 0);
    g_lane[2].u_sram.check_array(HB_BG_NPSF_A + set, iter, 0);
    g_lane[3].u_sram.check_array(HB_BG_NPSF_A + set, iter, 0);
  endtask

  // Procedure II: clear, then 16 steps of the pattern write and r0,w1,r1,w0,r0 per set
  task automatic procedure_two(bit check_steps);
    logic [23:0] w0;
    logic [23:0] base;
    w0 = {21'd0, op(HB_OPK_W, 0)};
    base = {
      9'd0, op(HB_OPK_R, 0), op(HB_OPK_W, 0), op(HB_OPK_R, 1), op(HB_OPK_W, 1), op(HB_OPK_R, 0)
    };
    element(w0, 0, HB_BG_SOLID, 0, 0);
    for (int set = 0; set < 2; set++) begin
      for (int iter = 0; iter < 16; iter++) begin
        element(w0, 0, HB_BG_NPSF_A + set, iter, 1 + 2 * set);
        if (check_steps) check_patterns(set, iter);
        element(base, 4, HB_BG_NPSF_A + set, iter, 2 + 2 * set);
        if (check_steps) check_patterns(set, iter);
      end
    end
    repeat (12) @(negedge clk);
  endtask

  // One NPSF per memory, then Procedure II, which every lane must fail
  task automatic fault_pass(string kind, bit blocked, bit value[4], int row[4], int col[4],
                            int pattern[4]);
    sequencer.clear_results();
    g_lane[0].u_sram.clear_record();
    g_lane[1].u_sram.clear_record();
    g_lane[2].u_sram.clear_record();
    g_lane[3].u_sram.clear_record();
    g_lane[0].u_sram.set_fault(blocked, value[0], row[0], col[0], pattern[0]);
    g_lane[1].u_sram.set_fault(blocked, value[1], row[1], col[1], pattern[1]);
    g_lane[2].u_sram.set_fault(blocked, value[2], row[2], col[2], pattern[2]);
    g_lane[3].u_sram.set_fault(blocked, value[3], row[3], col[3], pattern[3]);
    procedure_two(0);
    for (int lane = 0; lane < NM; lane++)
      check(lane_fail[lane] && lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W] != 0, $sformatf(
            "lane %0d misses its %s at row %0d, column %0d, pattern %b",
            lane,
            kind,
            row[lane],
            col[lane],
            pattern[lane][3:0]
            ));
  endtask

  initial begin
    bench = "tb_lane_npsf";
    repeat (4) @(negedge clk);
    rst_n = 1;
    sched_por_tm = 1;
    sched_lane_act = {NM{1'b1}};
    sequencer.seq_bc_run = 1;
    repeat (2) @(negedge clk);

    // Fault-free: the patterns land, no lane fails, every inner cell sees all 32
    procedure_two(1);
    for (int lane = 0; lane < NM; lane++)
    check(!lane_fail[lane] && lane_fail_count[HB_MS_COUNT_W*lane+:HB_MS_COUNT_W] == 0, $sformatf(
          "lane %0d fails a fault-free memory", lane));
    g_lane[0].u_sram.check_coverage(HB_MEM_DEPTH[0+:16]);
    g_lane[1].u_sram.check_coverage(HB_MEM_DEPTH[16+:16]);
    g_lane[2].u_sram.check_coverage(HB_MEM_DEPTH[32+:16]);
    g_lane[3].u_sram.check_coverage(HB_MEM_DEPTH[48+:16]);

    // One static NPSF per memory, a different cell and pattern each, all found. The patterns
    // put the east and west neighbors at different values, which word writes on the word
    // grid never apply with column mux 1 or 2.
    fault_pass("forced NPSF", 0, '{1, 0, 1, 0}, '{40, 131, 77, 200}, '{9, 6, 20, 11},
               '{4'b1000, 4'b0010, 4'b1101, 4'b0111});

    // A base cell that cannot fall from 1 under one pattern, in set A on memories 0 and 2
    // and in set B on 1 and 3. The pattern write of the next step clears each of these
    // cells before any other read, so only the last read of the step finds them.
    fault_pass("blocked fall", 1, '{1, 1, 1, 1}, '{98, 42, 102, 200}, '{27, 14, 29, 14},
               '{4'b1011, 4'b1111, 4'b1100, 4'b1010});

    // A base cell that cannot rise from 0 under one pattern
    fault_pass("blocked rise", 1, '{0, 0, 0, 0}, '{40, 131, 77, 200}, '{9, 6, 20, 11},
               '{4'b0110, 4'b1011, 4'b0001, 4'b1100});

    check(port_error_cycles == 0, $sformatf("%0d cycles with a port error", port_error_cycles));
    $display("tb_lane_npsf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lane_npsf failed");
    $finish;
  end
endmodule

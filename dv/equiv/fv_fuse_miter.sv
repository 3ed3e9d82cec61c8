// Clean and faulty fuse controller side by side, from reset on
module fv_fuse_miter (
    clk,
    rst_n,
    sched_fuse_load_p,
    acc_cmd_fuse_append_p,
    rchain_busy,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    acc_win_rd,
    acc_win_addr,
    fuse_rdata,
    fuse_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NE = HB_NMEM * (HB_SPARE_ROWS + HB_SPARE_COLS);
  localparam integer TW = HB_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire sched_fuse_load_p;
  input wire acc_cmd_fuse_append_p;
  input wire rchain_busy;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [TW-1:0] alloc_wr_target;
  input wire acc_win_rd;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] fuse_rdata;
  input wire fuse_busy;

  wire gold_fuse_load_done_p;
  wire gold_fuse_ctl_busy;
  wire gold_fuse_loaded;
  wire gold_fuse_err_p;
  wire [31:0] gold_fuse_status;
  wire [NE-1:0] gold_fuse_tab_valid;
  wire [NE*TW-1:0] gold_fuse_tab_target;
  wire [NE-1:0] gold_fuse_tab_fused;
  wire [31:0] gold_fuse_win_rdata;
  wire [HB_FUSE_AW-1:0] gold_fuse_addr;
  wire gold_fuse_rd;
  wire gold_fuse_pgm;
  wire [4:0] gold_fuse_pgm_bit;
  wire gate_fuse_load_done_p;
  wire gate_fuse_ctl_busy;
  wire gate_fuse_loaded;
  wire gate_fuse_err_p;
  wire [31:0] gate_fuse_status;
  wire [NE-1:0] gate_fuse_tab_valid;
  wire [NE*TW-1:0] gate_fuse_tab_target;
  wire [NE-1:0] gate_fuse_tab_fused;
  wire [31:0] gate_fuse_win_rdata;
  wire [HB_FUSE_AW-1:0] gate_fuse_addr;
  wire gate_fuse_rd;
  wire gate_fuse_pgm;
  wire [4:0] gate_fuse_pgm_bit;

  hb_fuse_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(gold_fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(gold_fuse_ctl_busy),
      .fuse_loaded(gold_fuse_loaded),
      .fuse_err_p(gold_fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(gold_fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(gold_fuse_tab_valid),
      .fuse_tab_target(gold_fuse_tab_target),
      .fuse_tab_fused(gold_fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(gold_fuse_win_rdata),
      .fuse_addr(gold_fuse_addr),
      .fuse_rd(gold_fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(gold_fuse_pgm),
      .fuse_pgm_bit(gold_fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

  hb_fuse_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fuse_load_p(sched_fuse_load_p),
      .fuse_load_done_p(gate_fuse_load_done_p),
      .acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .fuse_ctl_busy(gate_fuse_ctl_busy),
      .fuse_loaded(gate_fuse_loaded),
      .fuse_err_p(gate_fuse_err_p),
      .rchain_busy(rchain_busy),
      .fuse_status(gate_fuse_status),
      .alloc_wr_p(alloc_wr_p),
      .alloc_wr_mem(alloc_wr_mem),
      .alloc_wr_spare(alloc_wr_spare),
      .alloc_wr_target(alloc_wr_target),
      .fuse_tab_valid(gate_fuse_tab_valid),
      .fuse_tab_target(gate_fuse_tab_target),
      .fuse_tab_fused(gate_fuse_tab_fused),
      .acc_win_rd(acc_win_rd),
      .acc_win_addr(acc_win_addr),
      .fuse_win_rdata(gate_fuse_win_rdata),
      .fuse_addr(gate_fuse_addr),
      .fuse_rd(gate_fuse_rd),
      .fuse_rdata(fuse_rdata),
      .fuse_pgm(gate_fuse_pgm),
      .fuse_pgm_bit(gate_fuse_pgm_bit),
      .fuse_busy(fuse_busy)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  always @(*) begin
    if (!fv_first) begin
      assert (gold_fuse_load_done_p == gate_fuse_load_done_p);
      assert (gold_fuse_ctl_busy == gate_fuse_ctl_busy);
      assert (gold_fuse_loaded == gate_fuse_loaded);
      assert (gold_fuse_err_p == gate_fuse_err_p);
      assert (gold_fuse_status == gate_fuse_status);
      assert (gold_fuse_tab_valid == gate_fuse_tab_valid);
      assert (gold_fuse_tab_target == gate_fuse_tab_target);
      assert (gold_fuse_tab_fused == gate_fuse_tab_fused);
      assert (gold_fuse_win_rdata == gate_fuse_win_rdata);
      assert (gold_fuse_addr == gate_fuse_addr);
      assert (gold_fuse_rd == gate_fuse_rd);
      assert (gold_fuse_pgm == gate_fuse_pgm);
      assert (gold_fuse_pgm_bit == gate_fuse_pgm_bit);
    end
  end

endmodule

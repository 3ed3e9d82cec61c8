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

  // State that reads the faulty register, set by the proof script
  parameter [4:0] READ_STATE = 5'd0;

  input wire clk;
  input wire rst_n;
  input wire sched_fuse_load_p;
  input wire acc_cmd_fuse_append_p;
  input wire rchain_busy;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [HB_TARGET_W-1:0] alloc_wr_target;
  input wire acc_win_rd;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] fuse_rdata;
  input wire fuse_busy;

  // High when an output or a compared flop differs
  wire trigger;

  fv_fuse_pair pair (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_sched_fuse_load_p(sched_fuse_load_p),
      .in_acc_cmd_fuse_append_p(acc_cmd_fuse_append_p),
      .in_rchain_busy(rchain_busy),
      .in_alloc_wr_p(alloc_wr_p),
      .in_alloc_wr_mem(alloc_wr_mem),
      .in_alloc_wr_spare(alloc_wr_spare),
      .in_alloc_wr_target(alloc_wr_target),
      .in_acc_win_rd(acc_win_rd),
      .in_acc_win_addr(acc_win_addr),
      .in_fuse_rdata(fuse_rdata),
      .in_fuse_busy(fuse_busy),
      .trigger(trigger)
  );

  // Driven by the proof script from the two copies
  wire [4:0] gold_state;
  wire [31:0] gold_register;
  wire [31:0] gate_register;

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // The second check makes the first one inductive
  always @(*) begin
    if (!fv_first) begin
      assert (!trigger);
      if (gold_state == READ_STATE) assert (gold_register == gate_register);
    end
  end

endmodule

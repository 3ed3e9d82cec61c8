// Formal harness of hb_rchain with immediate forms of the checker's control rules
module fv_rchain (
    clk,
    rst_n,
    sched_chain_start_p,
    fuse_tab_valid,
    fuse_tab_target,
    rep_sdo_last
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NE = HB_NMEM * (HB_SPARE_ROWS + HB_SPARE_COLS);

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*HB_TARGET_W-1:0] fuse_tab_target;
  input wire rep_sdo_last;

  wire rep_shift;
  wire rep_update;
  wire rep_capture;
  wire rep_sdi_first;
  wire rchain_busy;
  wire rchain_done_p;
  wire rchain_err_p;
  wire [4:0] rchain_err_mem;

  hb_rchain dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .rep_shift(rep_shift),
      .rep_update(rep_update),
      .rep_capture(rep_capture),
      .rep_sdi_first(rep_sdi_first),
      .rep_sdo_last(rep_sdo_last),
      .rchain_busy(rchain_busy),
      .rchain_done_p(rchain_done_p),
      .rchain_err_p(rchain_err_p),
      .rchain_err_mem(rchain_err_mem)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      assert ({1'b0, rep_shift} + {1'b0, rep_update} + {1'b0, rep_capture} <= 2'd1);
      assert (!(rep_shift || rep_update || rep_capture) || rchain_busy);
      assert (!rep_sdi_first || rep_shift);
      assert (!rchain_done_p || !rchain_busy);
    end
  end

endmodule

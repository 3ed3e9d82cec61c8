// Clean and faulty repair chain side by side, from reset on
module fv_rchain_miter (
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
  localparam integer OUT_W = 4 + 3 + 5;

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*HB_TARGET_W-1:0] fuse_tab_target;
  input wire rep_sdo_last;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  hb_rchain_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .rep_shift(gold_out[0]),
      .rep_update(gold_out[1]),
      .rep_capture(gold_out[2]),
      .rep_sdi_first(gold_out[3]),
      .rep_sdo_last(rep_sdo_last),
      .rchain_busy(gold_out[4]),
      .rchain_done_p(gold_out[5]),
      .rchain_err_p(gold_out[6]),
      .rchain_err_mem(gold_out[11:7])
  );

  hb_rchain_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .sched_chain_start_p(sched_chain_start_p),
      .fuse_tab_valid(fuse_tab_valid),
      .fuse_tab_target(fuse_tab_target),
      .rep_shift(gate_out[0]),
      .rep_update(gate_out[1]),
      .rep_capture(gate_out[2]),
      .rep_sdi_first(gate_out[3]),
      .rep_sdo_last(rep_sdo_last),
      .rchain_busy(gate_out[4]),
      .rchain_done_p(gate_out[5]),
      .rchain_err_p(gate_out[6]),
      .rchain_err_mem(gate_out[11:7])
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  always @(*) if (!fv_first) assert (gold_out == gate_out);

endmodule

// Broadcast pair fields of the clean and the faulty sequencer, from reset on
module fv_seq_pair_miter (
    clk,
    rst_n,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_seq_transparent,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    acc_win_rd,
    acc_win_wr,
    acc_win_addr,
    acc_win_wdata,
    acc_win_strb,
    lane_tag,
    lane_idle
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_seq_start_p;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_abort;
  input wire sched_seq_transparent;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire acc_win_rd;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire [31:0] acc_win_wdata;
  input wire [3:0] acc_win_strb;
  input wire [HB_NMEM-1:0] lane_tag;
  input wire [HB_NMEM-1:0] lane_idle;

  wire [HB_PAIR_W-1:0] gold_bc_pair;
  wire [HB_PAIR_W-1:0] gate_bc_pair;

  hb_seq_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .sched_seq_start_p(sched_seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(sched_seq_abort),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_lane_act(sched_lane_act),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle),
      .seq_bc_pair(gold_bc_pair)
  );

  hb_seq_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .sched_seq_start_p(sched_seq_start_p),
      .sched_seq_alg(sched_seq_alg),
      .sched_seq_ustart(sched_seq_ustart),
      .sched_seq_abort(sched_seq_abort),
      .sched_seq_transparent(sched_seq_transparent),
      .sched_log_en(sched_log_en),
      .sched_bira_en(sched_bira_en),
      .sched_lane_act(sched_lane_act),
      .acc_win_rd(acc_win_rd),
      .acc_win_wr(acc_win_wr),
      .acc_win_addr(acc_win_addr),
      .acc_win_wdata(acc_win_wdata),
      .acc_win_strb(acc_win_strb),
      .lane_tag(lane_tag),
      .lane_idle(lane_idle),
      .seq_bc_pair(gate_bc_pair)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  always @(*) if (!fv_first) assert (gold_bc_pair == gate_bc_pair);

endmodule

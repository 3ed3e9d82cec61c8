// Repair chain invariants: one control at a time, the shift counts and the cycle bound
module hb_rchain_chk (
    clk,
    rst_n,
    sched_chain_start_p,
    fuse_tab_valid,
    fuse_tab_target,
    rep_shift,
    rep_update,
    rep_capture,
    rchain_busy,
    rchain_done_p,
    rchain_err_p
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int NE = HB_NMEM * S;
  localparam int TW = HB_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*TW-1:0] fuse_tab_target;
  input wire rep_shift;
  input wire rep_update;
  input wire rep_capture;
  input wire rchain_busy;
  input wire rchain_done_p;
  input wire rchain_err_p;

  function automatic int chain_length();
    int length = 0;
    for (int mem = 0; mem < HB_NMEM; mem++) begin
      length += HB_SPARE_ROWS * (int'(HB_MEM_RAW[16*mem+:16]) + 1);
      length += HB_SPARE_COLS * (int'(HB_MEM_BW[16*mem+:16]) + 1);
    end
    return length;
  endfunction

  localparam int LEN = chain_length();

  // Progress of the current broadcast
  int shifts;
  int cycles;
  int updates;
  int captures;
  bit err_seen;
  bit active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts   <= 0;
      cycles   <= 0;
      updates  <= 0;
      captures <= 0;
      err_seen <= 1'b0;
      active   <= 1'b0;
    end else if (sched_chain_start_p) begin
      shifts   <= 0;
      cycles   <= 1;
      updates  <= 0;
      captures <= 0;
      err_seen <= 1'b0;
      active   <= 1'b1;
    end else begin
      if (rep_shift) shifts <= shifts + 1;
      else if (rep_update || rep_capture) shifts <= 0;
      if (active) cycles <= cycles + 1;
      if (rchain_done_p) active <= 1'b0;
      if (rep_update) updates <= updates + 1;
      if (rep_capture) captures <= captures + 1;
      if (rchain_err_p) err_seen <= 1'b1;
    end
  end

  // Exactly one of the three controls, or none
  a_controls_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rep_shift, rep_update, rep_capture}
  ));

  a_controls_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rep_shift || rep_update || rep_capture) |-> rchain_busy);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_chain_start_p |-> !rchain_busy);

  // One full shift, one update, one capture, one full shift
  a_update_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n) rep_update |-> shifts == LEN && updates == 0);

  a_capture_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) rep_update |=> rep_capture);

  a_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rchain_done_p |-> shifts == LEN && updates == 1 && captures == 1);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) rchain_done_p |-> cycles <= 2 * LEN + 16);

  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) rchain_err_p |-> !err_seen);

  // The table holds still while it is broadcast
  a_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rchain_busy && $past(
      rchain_busy
  ) |-> $stable(
      fuse_tab_valid
  ) && $stable(
      fuse_tab_target
  ));

endmodule

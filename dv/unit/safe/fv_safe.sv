// Formal harness of hb_safe: the window rule and the grant timeout
module fv_safe (
    clk,
    rst_n,
    acc_safe_ctrl,
    acc_safe_period,
    acc_safe_mask,
    acc_safe_gnt_to,
    sched_ready,
    sched_safe_grant_p,
    sched_req,
    seq_done_p,
    own_gnt,
    lane_window,
    lane_sig_valid,
    lane_sig_data,
    lane_restore_done_p
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer MW = HB_MISR_W;

  input wire clk;
  input wire rst_n;
  input wire [31:0] acc_safe_ctrl;
  input wire [31:0] acc_safe_period;
  input wire [NM-1:0] acc_safe_mask;
  input wire [15:0] acc_safe_gnt_to;
  input wire sched_ready;
  input wire sched_safe_grant_p;
  input wire [NM-1:0] sched_req;
  input wire seq_done_p;
  input wire [NM-1:0] own_gnt;
  input wire [NM-1:0] lane_window;
  input wire [NM-1:0] lane_sig_valid;
  input wire [HB_DW_SUM-1:0] lane_sig_data;
  input wire [NM-1:0] lane_restore_done_p;

  wire safe_claim;
  wire [NM-1:0] safe_lane_act;
  wire safe_seq_start_p;
  wire safe_seq_abort;
  wire safe_check_p;
  wire safe_restore_p;
  wire [MW-1:0] safe_check_mask;
  wire [NM-1:0] safe_req;
  wire [NM-1:0] own_intact;
  wire safe_err_safe_p;
  wire safe_err_gnt_p;
  wire [NM-1:0] safe_failed_set;
  wire [NM-1:0] safe_skipped_set;
  wire [31:0] safe_status;

  hb_safe dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_safe_ctrl(acc_safe_ctrl),
      .acc_safe_period(acc_safe_period),
      .acc_safe_mask(acc_safe_mask),
      .acc_safe_gnt_to(acc_safe_gnt_to),
      .sched_ready(sched_ready),
      .sched_safe_grant_p(sched_safe_grant_p),
      .sched_req(sched_req),
      .seq_done_p(seq_done_p),
      .own_gnt(own_gnt),
      .lane_window(lane_window),
      .lane_sig_valid(lane_sig_valid),
      .lane_sig_data(lane_sig_data),
      .lane_restore_done_p(lane_restore_done_p),
      .safe_claim(safe_claim),
      .safe_lane_act(safe_lane_act),
      .safe_seq_start_p(safe_seq_start_p),
      .safe_seq_abort(safe_seq_abort),
      .safe_check_p(safe_check_p),
      .safe_restore_p(safe_restore_p),
      .safe_check_mask(safe_check_mask),
      .safe_req(safe_req),
      .own_intact(own_intact),
      .safe_err_safe_p(safe_err_safe_p),
      .safe_err_gnt_p(safe_err_gnt_p),
      .safe_failed_set(safe_failed_set),
      .safe_skipped_set(safe_skipped_set),
      .safe_status(safe_status)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // Engine held from the granted claim until the claim falls
  reg fv_held_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_held_q <= 1'b0;
    else if (sched_safe_grant_p) fv_held_q <= 1'b1;
    else if (!safe_claim) fv_held_q <= 1'b0;
  end

  // The scheduler grants a raised claim once, and the timeout is kept small
  always @(*) begin
    if (sched_safe_grant_p) assume (safe_claim && !fv_held_q);
    assume (acc_safe_gnt_to[15:4] == 12'd0);
  end

  // Requests and grants of the last two cycles
  reg [NM-1:0] fv_req_q;
  reg [NM-1:0] fv_gnt_q;
  reg [NM-1:0] fv_gnt_q2;
  reg [NM-1:0] fv_window_q;
  reg [NM-1:0] fv_window_q2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_req_q <= {NM{1'b0}};
      fv_gnt_q <= {NM{1'b0}};
      fv_gnt_q2 <= {NM{1'b0}};
      fv_window_q <= {NM{1'b0}};
      fv_window_q2 <= {NM{1'b0}};
    end else begin
      fv_req_q <= safe_req;
      fv_gnt_q <= own_gnt;
      fv_gnt_q2 <= fv_gnt_q;
      fv_window_q <= lane_window;
      fv_window_q2 <= fv_window_q;
    end
  end

  // A lane sets its window flag in the cycle after it saw the grant high over the request,
  // and keeps it until the request falls
  always @(*) begin
    assume ((lane_window & ~(fv_req_q & (fv_gnt_q | fv_window_q))) == {NM{1'b0}});
    assume ((fv_window_q & safe_req & ~lane_window) == {NM{1'b0}});
  end

  // Cycles since the request rose, while no grant has been seen, and the timeout in force
  reg fv_waiting_q;
  reg [4:0] fv_wait_q;
  reg [15:0] fv_gnt_to_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_waiting_q <= 1'b0;
      fv_wait_q <= 5'd0;
      fv_gnt_to_q <= 16'd0;
    end else begin
      if (sched_safe_grant_p) fv_gnt_to_q <= acc_safe_gnt_to;
      if (safe_req == {NM{1'b0}}) begin
        fv_waiting_q <= 1'b0;
        fv_wait_q <= 5'd0;
      end else if (fv_req_q == {NM{1'b0}}) begin
        fv_waiting_q <= (own_gnt & safe_req) == {NM{1'b0}};
        fv_wait_q <= 5'd1;
      end else if (fv_waiting_q) begin
        fv_waiting_q <= (own_gnt & safe_req) == {NM{1'b0}};
        if (fv_wait_q != 5'd31) fv_wait_q <= fv_wait_q + 5'd1;
      end
    end
  end

  wire [NM-1:0] fv_rose = safe_req & ~fv_req_q;
  wire [NM-1:0] fv_fell = fv_req_q & ~safe_req;
  wire fv_command = safe_seq_start_p || safe_check_p;

  always @(posedge clk) begin
    if (rst_n && !fv_first) begin
      // The window rule: one memory, raised over a low grant, only inside the claim
      assert ((safe_req & (safe_req - 1'b1)) == {NM{1'b0}});
      assert ((fv_rose & fv_gnt_q) == {NM{1'b0}});
      if (safe_req != {NM{1'b0}}) assert (fv_held_q);
      if (fv_command || safe_restore_p || safe_seq_abort) assert (fv_held_q);

      // A check or march starts only on a window opened by a high grant over the request
      if (fv_command) assert ((fv_req_q & fv_gnt_q2 & fv_window_q2) != {NM{1'b0}});

      // Without a grant the request falls between SAFE_GNT_TO and SAFE_GNT_TO + 4 cycles
      // after it rose
      if (fv_waiting_q) assert ({11'd0, fv_wait_q} <= fv_gnt_to_q + 16'd4);
      if (fv_waiting_q && fv_fell != {NM{1'b0}}) assert ({11'd0, fv_wait_q} >= fv_gnt_to_q);
    end
  end

endmodule

// Formal harness of hb_bira_lane: the hold keeps the queue from overflowing, every
// accepted word is dropped with a cover for each failing bit or reaches the step once, and
// deferred pair-read fails only set their flag
module fv_bira_lane (
    clk,
    rst_n,
    sched_bira_clr_p,
    tab_valid,
    tab_target,
    fv_issue,
    fv_fail,
    fv_pair,
    fv_bits,
    fv_row
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer SR = HB_SPARE_ROWS;
  localparam integer SC = HB_SPARE_COLS;
  localparam integer S = SR + SC;
  localparam integer E = 2 * SR * SC;
  localparam integer TW = HB_TARGET_W;
  localparam integer SBW = 7;
  localparam integer RAW = HB_MEM_RAW[15:0];
  localparam integer DW = HB_MEM_WIDTH[15:0];
  localparam integer STAGES = HB_MEM_STAGES[15:0];
  localparam integer RLAT = HB_MEM_RLAT[15:0];
  localparam integer DEPTH = 5 + 2 * STAGES + RLAT;
  // Issue to compare, as in the lane: the issue register, the port stages both ways, the
  // read latency and the compare register
  localparam integer LOOP = 2 + 2 * STAGES + RLAT;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire fv_issue;
  input wire fv_fail;
  input wire fv_pair;
  input wire [DW-1:0] fv_bits;
  input wire [RAW-1:0] fv_row;

  wire bira_hold;

  // Reads on their way to the compare
  reg [LOOP-1:0] flight_q;
  wire lane_read_p = fv_issue && !bira_hold;
  wire at_compare = flight_q[LOOP-1];
  // A deferred fail stays out of the analysis and credits like a clean read, as in hb_lane
  wire lane_cmp_defer_s1 = at_compare && fv_fail && fv_pair;
  wire lane_cmp_fail_s1 = at_compare && fv_fail && !fv_pair;
  wire lane_credit_clean = at_compare && (!fv_fail || fv_pair);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight_q <= {LOOP{1'b0}};
    else flight_q <= {flight_q[LOOP-2:0], lane_read_p};
  end

  wire bira_busy;
  wire bira_fail;
  wire bira_defer;
  wire bira_unrep;
  wire [S-1:0] bira_new_valid;
  wire [S*TW-1:0] bira_new_target;
  wire [E-1:0] bira_store_valid;
  wire [E*TW-1:0] bira_store_row;
  wire [E*SBW-1:0] bira_store_bit;

  hb_bira_lane #(
      .LANE(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_bira_clr_p(sched_bira_clr_p),
      .bira_en(1'b1),
      .tab_valid(tab_valid),
      .tab_target(tab_target),
      .spare_flag({S{1'b0}}),
      .spare_more({S{1'b0}}),
      .lane_read_p(lane_read_p),
      .lane_credit_clean(lane_credit_clean),
      .lane_credit_drop(1'b0),
      .lane_cmp_fail_s1(lane_cmp_fail_s1),
      .lane_cmp_defer_s1(lane_cmp_defer_s1),
      .lane_cmp_bits_s1(fv_bits),
      .lane_cmp_addr_s1(fv_row),
      .bira_hold(bira_hold),
      .bira_busy(bira_busy),
      .bira_fail(bira_fail),
      .bira_defer(bira_defer),
      .bira_unrep(bira_unrep),
      .bira_new_valid(bira_new_valid),
      .bira_new_target(bira_new_target),
      .bira_store_valid(bira_store_valid),
      .bira_store_row(bira_store_row),
      .bira_store_bit(bira_store_bit)
  );

  // Reset in the first step, free after it
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) if (fv_first) assume (!rst_n);

  // Environment: a pass starts with nothing in flight, the table holds still, and a
  // failing read has a failing bit
  reg started_q;
  reg [S-1:0] tab_valid_q;
  reg [S*TW-1:0] tab_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      tab_valid_q <= {S{1'b0}};
      tab_target_q <= {S * TW{1'b0}};
    end else begin
      started_q <= 1'b1;
      tab_valid_q <= tab_valid;
      tab_target_q <= tab_target;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (sched_bira_clr_p) assume (flight_q == {LOOP{1'b0}} && !fv_issue);
      if (started_q) assume (tab_valid == tab_valid_q && tab_target == tab_target_q);
      if (at_compare && fv_fail) assume (fv_bits != {DW{1'b0}});
    end
  end

  // Reads in flight, counted from the events of the harness
  reg [3:0] in_flight_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= 4'd0;
    else if (sched_bira_clr_p) in_flight_q <= 4'd0;
    else in_flight_q <= in_flight_q + lane_read_p - at_compare;
  end

  // Fails of the pass that entered the analysis, and deferred ones
  reg fail_seen_q;
  reg defer_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_seen_q  <= 1'b0;
      defer_seen_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      fail_seen_q  <= 1'b0;
      defer_seen_q <= 1'b0;
    end else begin
      if (lane_cmp_fail_s1) fail_seen_q <= 1'b1;
      if (lane_cmp_defer_s1) defer_seen_q <= 1'b1;
    end
  end

  // Word tokens: accepted, dropped by the filter and taken by the step
  reg [3:0] accepted_q;
  reg [3:0] dropped_q;
  reg [3:0] taken_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 4'd0;
      dropped_q <= 4'd0;
      taken_q <= 4'd0;
    end else if (sched_bira_clr_p) begin
      accepted_q <= 4'd0;
      dropped_q <= 4'd0;
      taken_q <= 4'd0;
    end else begin
      accepted_q <= accepted_q + dut.bira_accept_s1;
      dropped_q <= dropped_q + dut.filter_drop;
      taken_q <= taken_q + dut.queue_pop;
    end
  end

  // The failing bits of the word in the filter, and the cover of each
  reg [ DW-1:0] word_bits_q;
  reg [RAW-1:0] word_row_q;
  always @(posedge clk) begin
    if (dut.bira_accept_s1) begin
      word_bits_q <= fv_bits;
      word_row_q  <= fv_row;
    end
  end

  reg [DW-1:0] word_open;
  integer data_bit;
  integer spare;
  integer entry;
  reg under_old;
  reg covered;
  always @(*) begin
    for (data_bit = 0; data_bit < DW; data_bit = data_bit + 1) begin
      under_old = 1'b0;
      covered   = 1'b0;
      for (spare = SR; spare < S; spare = spare + 1) begin
        if (tab_valid[spare] && tab_target[spare*TW+:TW] == data_bit) under_old = 1'b1;
        if (bira_new_valid[spare] && bira_new_target[spare*TW+:TW] == data_bit) covered = 1'b1;
      end
      if (!under_old) begin
        for (spare = 0; spare < SR; spare = spare + 1) begin
          if (bira_new_valid[spare] && bira_new_target[spare*TW+:TW] == word_row_q) covered = 1'b1;
        end
        for (entry = 0; entry < E; entry = entry + 1) begin
          if (bira_store_valid[entry] && bira_store_row[entry*TW+:TW] == word_row_q &&
              bira_store_bit[entry*SBW+:SBW] == data_bit)
            covered = 1'b1;
        end
      end
      word_open[data_bit] = word_bits_q[data_bit] && !covered;
    end
  end

  always @(posedge clk) begin
    if (rst_n && started_q && !sched_bira_clr_p) begin
      // The lane holds before the queue can overflow
      assert (!(dut.filter_push && !dut.queue_pop && dut.queue_count_q == DEPTH));
      assert (dut.bira_credit_q + in_flight_q + dut.bira_valid_s2 + dut.bira_drop_q +
              dut.queue_count_q == DEPTH);
      assert (!bira_hold || dut.queue_count_q != 0);
      // Each word is dropped or queued, and each queued word reaches the step once
      assert (!dut.bira_valid_s2 || (dut.filter_push != dut.filter_drop));
      assert (accepted_q == dropped_q + taken_q + dut.bira_valid_s2 + dut.queue_count_q);
      assert (!dut.queue_pop || dut.step_go || bira_unrep);
      assert (!dut.filter_drop || bira_unrep || word_open == {DW{1'b0}});
      // A deferred fail only sets its own flag
      assert (bira_fail == fail_seen_q && bira_defer == defer_seen_q);
    end
  end

endmodule

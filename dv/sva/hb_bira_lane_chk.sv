// Invariants of the lane analysis, bound into every instance
module hb_bira_lane_chk (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    lane_cmp_fail_s1,
    bira_accept_s1,
    bira_valid_s2,
    cell_left,
    slot_fill,
    step_unrep,
    bira_busy,
    bira_fail,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit
);
  parameter int SR = 1;
  parameter int SC = 0;
  parameter int EV = 1;
  parameter int KV = 1;
  parameter int TW = 13;
  parameter int SBW = 7;
  localparam int S = SR + SC;
  localparam int E = 2 * SR * SC;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire lane_cmp_fail_s1;
  input wire bira_accept_s1;
  input wire bira_valid_s2;
  input wire [KV-1:0] cell_left;
  input wire [EV-1:0] slot_fill;
  input wire step_unrep;
  input wire bira_busy;
  input wire bira_fail;
  input wire bira_unrep;
  input wire [S-1:0] bira_new_valid;
  input wire [S*TW-1:0] bira_new_target;
  input wire [EV-1:0] bira_store_valid;
  input wire [EV*TW-1:0] bira_store_row;
  input wire [EV*SBW-1:0] bira_store_bit;

  wire [S+S*TW+EV+EV*TW+EV*SBW+1:0] results = {
    bira_fail,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit
  };

  // Every fail is taken in its own cycle
  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      bira_accept_s1 == (bira_en && lane_cmp_fail_s1 && !sched_bira_clr_p));

  a_stage :
  assert property (@(posedge clk) disable iff (!rst_n) bira_valid_s2 == $past(bira_accept_s1));

  // Every cell left open by a step gets a slot, unless the step gives up
  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      bira_valid_s2 && !bira_unrep && !sched_bira_clr_p |-> step_unrep || ($countones(
      slot_fill
  ) == $countones(
      cell_left
  )));

  // A taken spare keeps its target for the whole pass, and only a free spare is taken
  // The spares are checked as one vector against last cycle's copy, which keeps the number
  // of concurrent assertions per lane small.
  logic [S-1:0] past_valid;
  logic [S*TW-1:0] past_target;
  logic [S-1:0] past_tab_valid;
  logic past_live;
  logic [S-1:0] spare_moved;

  always_ff @(posedge clk) begin
    past_valid <= bira_new_valid;
    past_target <= bira_new_target;
    past_tab_valid <= tab_valid;
    past_live <= rst_n && !sched_bira_clr_p;
  end

  always_comb begin
    for (int spare = 0; spare < S; spare++) begin
      spare_moved[spare] = past_valid[spare] && (!bira_new_valid[spare] ||
          bira_new_target[spare*TW+:TW] != past_target[spare*TW+:TW]);
    end
  end

  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) past_live |-> spare_moved == '0);

  a_old_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bira_new_valid & ~past_valid & past_tab_valid) == '0);

  // No target is given to two spares of one kind
  always @(posedge clk) begin
    if (rst_n) begin
      for (int first = 0; first < S; first++) begin
        for (int second = first + 1; second < S; second++) begin
          if ((first < SR) == (second < SR) && bira_new_valid[first] && bira_new_valid[second]) begin
            a_distinct_targets :
            assert (bira_new_target[first*TW+:TW] != bira_new_target[second*TW+:TW])
            else $error("hb_bira_lane_chk: spares %0d and %0d share a target", first, second);
          end
        end
      end
      for (int first = 0; first < E; first++) begin
        for (int second = first + 1; second < E; second++) begin
          if (bira_store_valid[first] && bira_store_valid[second]) begin
            a_store_unique :
            assert (bira_store_row[first*TW+:TW] != bira_store_row[second*TW+:TW] ||
                bira_store_bit[first*SBW+:SBW] != bira_store_bit[second*SBW+:SBW])
            else $error("hb_bira_lane_chk: store entries %0d and %0d hold one cell", first, second);
          end
        end
      end
    end
  end

  // Stored cells are open, because a new spare drops the cells it covers
  always @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry < E; entry++) begin
        for (int spare = 0; spare < S; spare++) begin
          if (bira_store_valid[entry] && bira_new_valid[spare]) begin
            a_store_open :
            assert ((spare < SR) ? bira_new_target[spare*TW+:TW] != bira_store_row[entry*TW+:TW] :
                bira_new_target[spare*TW+:TW] != TW'(bira_store_bit[entry*SBW+:SBW]))
            else $error("hb_bira_lane_chk: store entry %0d is covered by spare %0d", entry, spare);
          end
        end
      end
    end
  end

  // Flags hold within a pass
  a_unrep_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      bira_unrep && !sched_bira_clr_p |=> bira_unrep);

  a_fail_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) bira_fail && !sched_bira_clr_p |=> bira_fail);

  // Quiet means final
  a_idle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !bira_busy && !sched_bira_clr_p |=> $stable(
      results
  ));

  a_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) !bira_accept_s1 && !$past(
      bira_accept_s1
  ) && !$past(
      bira_accept_s1, 2
  ) && !$past(
      bira_accept_s1, 3
  ) && !sched_bira_clr_p |=> $stable(
      results
  ));

endmodule

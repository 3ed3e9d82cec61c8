// Invariants of the lane analysis, bound into every instance
module hb_bira_lane_chk (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    tab_target,
    lane_read_p,
    lane_credit_clean,
    lane_credit_drop,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    bira_row_s1,
    bira_accept_s1,
    bira_valid_s2,
    filter_push,
    filter_drop,
    bira_drop_q,
    queue_pop,
    step_go,
    queue_count_q,
    bira_credit_q,
    step_s2_q,
    cell_left,
    slot_fill,
    step_unrep,
    bira_hold,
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
  parameter int DW = 8;
  parameter int RAW = 6;
  parameter int DEPTH = 6;
  parameter int CRW = 4;
  localparam int S = SR + SC;
  localparam int E = 2 * SR * SC;
  // Steps that may change the state in one pass: the store, the cells new spares free in
  // it, the spares, and the step that finds no cover
  localparam int STEP_BOUND = E + 2 * SR * SC + S + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire lane_read_p;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_cmp_fail_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [RAW-1:0] bira_row_s1;
  input wire bira_accept_s1;
  input wire bira_valid_s2;
  input wire filter_push;
  input wire filter_drop;
  input wire bira_drop_q;
  input wire queue_pop;
  input wire step_go;
  input wire [CRW-1:0] queue_count_q;
  input wire [CRW-1:0] bira_credit_q;
  input wire step_s2_q;
  input wire [KV-1:0] cell_left;
  input wire [EV-1:0] slot_fill;
  input wire step_unrep;
  input wire bira_hold;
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

  // Last cycle's inputs of the rules
  // A registered antecedent is cleared by the reset, as the reset drops an attempt in
  // flight. An attempt from the edge that releases the reset would see the reset state, in
  // which the flags are low and the results hold, so the rules lose no failure there.
  logic accept_q;
  logic [$bits(results)-1:0] results_q;
  logic unrep_q;
  logic fail_q;
  logic idle_q;

  always_ff @(posedge clk) begin
    accept_q  <= bira_accept_s1;
    results_q <= results;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrep_q <= 1'b0;
      fail_q  <= 1'b0;
      idle_q  <= 1'b0;
    end else begin
      unrep_q <= bira_unrep && !sched_bira_clr_p;
      fail_q  <= bira_fail && !sched_bira_clr_p;
      idle_q  <= !bira_busy && !sched_bira_clr_p;
    end
  end

  // Spares against last cycle's copy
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

  // Pairs of spares and stored cells
  // The spares and the store change only at a step or a clear. We search the pairs only in
  // a cycle whose results differ from the last cycle's and hold the flags found otherwise.
  logic target_shared;
  logic cell_shared;
  logic cell_covered;
  logic [2:0] pairs_q;
  logic pairs_known_q;

  initial pairs_known_q = 1'b0;

  always @(posedge clk) begin
    pairs_q <= {target_shared, cell_shared, cell_covered};
    pairs_known_q <= 1'b1;
  end

  always_comb begin
    if (pairs_known_q && results == results_q) begin
      {target_shared, cell_shared, cell_covered} = pairs_q;
    end else begin
      target_shared = 1'b0;
      cell_shared   = 1'b0;
      cell_covered  = 1'b0;
      for (int first = 0; first < S; first++) begin
        for (int second = first + 1; second < S; second++) begin
          if ((first < SR) == (second < SR) && bira_new_valid[first] && bira_new_valid[second] &&
              bira_new_target[first*TW+:TW] == bira_new_target[second*TW+:TW])
            target_shared = 1'b1;
        end
      end
      for (int first = 0; first < E; first++) begin
        for (int second = first + 1; second < E; second++) begin
          if (bira_store_valid[first] && bira_store_valid[second] &&
              bira_store_row[first*TW+:TW] == bira_store_row[second*TW+:TW] &&
              bira_store_bit[first*SBW+:SBW] == bira_store_bit[second*SBW+:SBW])
            cell_shared = 1'b1;
        end
      end
      for (int entry = 0; entry < E; entry++) begin
        for (int spare = 0; spare < S; spare++) begin
          if (bira_store_valid[entry] && bira_new_valid[spare] && ((spare < SR) ?
              bira_new_target[spare*TW+:TW] == bira_store_row[entry*TW+:TW] :
              bira_new_target[spare*TW+:TW] == TW'(bira_store_bit[entry*SBW+:SBW])))
            cell_covered = 1'b1;
        end
      end
    end
  end

  // Reads in flight, counted from the lane's own events
  logic [CRW:0] in_flight;
  logic live;

  assign live = bira_en && !sched_bira_clr_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else if (!live) in_flight <= '0;
    else
      in_flight <= in_flight + lane_read_p - lane_credit_clean - lane_credit_drop - lane_cmp_fail_s1;
  end

  logic past_live_credit;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_live_credit <= 1'b0;
    else past_live_credit <= live;
  end

  // Failing bits of the word in stage 2 that no spare or stored cell covers
  logic [ DW-1:0] word_bits;
  logic [RAW-1:0] word_row;
  logic [ DW-1:0] word_open;

  always_ff @(posedge clk) begin
    if (bira_accept_s1) begin
      word_bits <= lane_cmp_bits_s1;
      word_row  <= bira_row_s1;
    end
  end

  // Only a drop that the rule looks at builds the cover of the word. A shift past the word
  // leaves a target beyond its bits out.
  localparam logic [DW-1:0] BIT0 = 1;

  always_comb begin
    logic [DW-1:0] under_old;
    logic [DW-1:0] covered;
    logic [DW-1:0] in_row;
    under_old = '0;
    covered = '0;
    in_row = '0;
    word_open = '0;
    if (filter_drop && !bira_unrep && !sched_bira_clr_p) begin
      for (int spare = SR; spare < S; spare++) begin
        if (tab_valid[spare]) under_old |= BIT0 << tab_target[spare*TW+:TW];
        if (bira_new_valid[spare]) covered |= BIT0 << bira_new_target[spare*TW+:TW];
      end
      for (int spare = 0; spare < SR; spare++) begin
        if (bira_new_valid[spare] && bira_new_target[spare*TW+:TW] == TW'(word_row)) in_row = '1;
      end
      for (int entry = 0; entry < E; entry++) begin
        if (bira_store_valid[entry] && bira_store_row[entry*TW+:TW] == TW'(word_row))
          in_row |= BIT0 << bira_store_bit[entry*SBW+:SBW];
      end
      word_open = word_bits & ~(covered | (in_row & ~under_old));
    end
  end

  // Steps that change the state in this pass
  int steps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) steps <= 0;
    else if (sched_bira_clr_p) steps <= 0;
    else if (step_s2_q) steps <= steps + 1;
  end

  // Rules
  localparam int RULES = 20;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    a_accept,
    a_stage,
    a_no_loss,
    a_kept,
    a_old_untouched,
    a_distinct_targets,
    a_store_unique,
    a_store_open,
    a_unrep_sticky,
    a_fail_sticky,
    a_idle_stable,
    a_credit_sum,
    a_hold_no_read,
    a_no_overflow,
    a_hold_backlog,
    a_word_once,
    a_pop_head,
    a_pop_to_step,
    a_drop_covered,
    a_step_bound
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Every fail is taken in its own cycle
    broken[a_accept] = bira_accept_s1 != (bira_en && lane_cmp_fail_s1 && !sched_bira_clr_p);
    broken[a_stage] = bira_valid_s2 != accept_q;

    // Every cell left open by a step gets a slot, unless the step gives up
    broken[a_no_loss] = step_s2_q && !bira_unrep && !sched_bira_clr_p &&
        !(step_unrep || $countones(slot_fill) == $countones(cell_left));

    // A taken spare keeps its target for the whole pass, and only a free spare is taken
    broken[a_kept] = past_live && spare_moved != '0;
    broken[a_old_untouched] = (bira_new_valid & ~past_valid & past_tab_valid) != '0;

    // No target is given to two spares of one kind, and stored cells are open, because a new
    // spare drops the cells it covers. These are checked at edges where rst_n is already
    // high and not at the edge that releases it.
    broken[a_distinct_targets] = rst_n && target_shared;
    broken[a_store_unique] = rst_n && cell_shared;
    broken[a_store_open] = rst_n && cell_covered;

    // Flags hold within a pass, and quiet means final
    broken[a_unrep_sticky] = unrep_q && !bira_unrep;
    broken[a_fail_sticky] = fail_q && !bira_fail;
    broken[a_idle_stable] = idle_q && results != results_q;

    // Every credit is a read in flight, a word in the filter or a queue entry, so the queue
    // never overflows while the lane holds at zero credits
    broken[a_credit_sum] = past_live_credit && live && int'(bira_credit_q) + int'(in_flight) +
        int'(bira_valid_s2) + int'(bira_drop_q) + int'(queue_count_q) != DEPTH;
    broken[a_hold_no_read] = bira_hold && lane_read_p;
    broken[a_no_overflow] = filter_push && !queue_pop && int'(queue_count_q) >= DEPTH;

    // A hold needs a backlog, so a run without fails never holds
    broken[a_hold_backlog] = bira_hold && queue_count_q == '0;

    // Every accepted word is dropped by the filter or leaves the queue to the step, once
    broken[a_word_once] = !sched_bira_clr_p && bira_valid_s2 && filter_push == filter_drop;
    broken[a_pop_head] = queue_pop && queue_count_q == '0;

    // A word leaves the queue only into stage 1, unless the lane is already unrepairable
    broken[a_pop_to_step] = queue_pop && !(step_go || bira_unrep);

    // A dropped word has a cover for each failing bit
    broken[a_drop_covered] = filter_drop && !bira_unrep && !sched_bira_clr_p && word_open != '0;

    // Steps that change the state stay within the bound of the specification
    broken[a_step_bound] = steps > STEP_BOUND;
  end

  function automatic string rule_names(logic [RULES-1:0] rules);
    string names = "";
    rule_e rule;
    for (int index = 0; index < RULES; index++) begin
      rule = rule_e'(index);
      if (rules[index]) names = {names, " ", rule.name()};
    end
    return names;
  endfunction

  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_bira_lane_chk: broken:%s", rule_names($sampled(broken)));

endmodule

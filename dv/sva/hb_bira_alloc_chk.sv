// Allocator invariants: writes only to free entries, once each, with every recorded fail of
// a given spare hidden, and done after every memory
module hb_bira_alloc_chk (
    clk,
    rst_n,
    sched_alloc_start_p,
    sched_alloc_mask,
    lane_bira_fail,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    fuse_tab_valid,
    fuse_tab_target,
    alloc_pick,
    alloc_pick_mem,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    alloc_busy,
    alloc_done_p,
    alloc_new,
    alloc_unrep
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int SR = HB_SPARE_ROWS;
  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int TW = HB_TARGET_W;
  localparam logic [NM-1:0] MEM_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire sched_alloc_start_p;
  input wire [NM-1:0] sched_alloc_mask;
  input wire [NM-1:0] lane_bira_fail;
  input wire [NM*S-1:0] lane_spare_tested;
  input wire [NM*2*S-1:0] lane_spare_count;
  input wire [NM*S-1:0] lane_spare_more;
  input wire [NM*2*S*TW-1:0] lane_spare_pos;
  input wire [NM*S-1:0] fuse_tab_valid;
  input wire [NM*S*TW-1:0] fuse_tab_target;
  input wire alloc_pick;
  input wire [4:0] alloc_pick_mem;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire [TW-1:0] alloc_wr_target;
  input wire alloc_busy;
  input wire alloc_done_p;
  input wire [NM-1:0] alloc_new;
  input wire [NM-1:0] alloc_unrep;

  // What the pass must handle, and what it has handled and written so far
  logic [NM-1:0] expect_q;
  logic [NM-1:0] handled_q;
  logic [NM*S-1:0] written_q;
  logic [NM*S*TW-1:0] written_target_q;
  logic [NM*S-1:0] start_valid_q;
  wire start_taken = sched_alloc_start_p && !alloc_busy;
  wire [31:0] wr_entry = 32'(alloc_wr_mem) * S + 32'(alloc_wr_spare);
  wire [NM-1:0] pick_onehot = MEM_ONE << alloc_pick_mem;
  wire [NM-1:0] wr_onehot = MEM_ONE << alloc_wr_mem;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
      handled_q <= '0;
      written_q <= '0;
      written_target_q <= '0;
      start_valid_q <= '0;
    end else if (start_taken) begin
      expect_q <= sched_alloc_mask & lane_bira_fail;
      handled_q <= '0;
      written_q <= '0;
      start_valid_q <= fuse_tab_valid;
    end else begin
      if (alloc_pick) handled_q <= handled_q | pick_onehot;
      if (alloc_wr_p && wr_entry < NM * S) begin
        written_q[wr_entry] <= 1'b1;
        written_target_q[TW*wr_entry+:TW] <= alloc_wr_target;
      end
    end
  end

  // Previous cycle
  logic taken_q;
  logic running_q;
  logic done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      running_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      taken_q <= start_taken;
      running_q <= alloc_busy && !alloc_done_p;
      done_q <= alloc_done_p;
    end
  end

  // Recorded fails of every written spare, against the entries valid at the start and the
  // writes of the pass. A recorded bit of a spare row is hidden by any column on that bit. A
  // recorded row of a spare column is hidden by a row with TESTED on it (valid or written)
  // above every row without TESTED that is valid there, since the access of that row then
  // goes to another wordline than at the spare test. Records count only with TESTED.
  function automatic logic column_on(int mem, logic [TW-1:0] bit_index);
    for (int spare = SR; spare < S; spare++) begin
      int entry = S * mem + spare;
      if (start_valid_q[entry] && fuse_tab_target[TW*entry+:TW] == bit_index) return 1'b1;
      if (written_q[entry] && written_target_q[TW*entry+:TW] == bit_index) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic row_on(int entry, logic [TW-1:0] row);
    return (start_valid_q[entry] && fuse_tab_target[TW*entry+:TW] == row) ||
        (written_q[entry] && written_target_q[TW*entry+:TW] == row);
  endfunction

  function automatic logic row_wins(int mem, logic [TW-1:0] row);
    for (int spare = 0; spare < SR; spare++) begin
      int   entry = S * mem + spare;
      logic above = 1'b1;
      if (!lane_spare_tested[entry] || !row_on(entry, row)) continue;
      for (int other = spare + 1; other < SR; other++) begin
        int other_entry = S * mem + other;
        if (!lane_spare_tested[other_entry] && start_valid_q[other_entry] &&
            fuse_tab_target[TW*other_entry+:TW] == row)
          above = 1'b0;
      end
      if (above) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The records are searched only in the cycle of alloc_done_p, the one cycle the rule
  // reads them
  logic records_hidden;

  always_comb begin
    int entry;
    int count;
    logic [TW-1:0] position;
    entry = 0;
    count = 0;
    position = '0;
    records_hidden = 1'b1;
    for (int mem = 0; mem < NM && alloc_done_p; mem++) begin
      for (int spare = 0; spare < S; spare++) begin
        entry = S * mem + spare;
        count = lane_spare_tested[entry] ? int'(lane_spare_count[2*entry+:2]) : 0;
        if (!written_q[entry]) continue;
        for (int place = 0; place < 2 && place < count; place++) begin
          position = lane_spare_pos[TW*(2*entry+place)+:TW];
          if (spare < SR && !column_on(mem, position)) records_hidden = 1'b0;
          if (spare >= SR && !row_wins(mem, position)) records_hidden = 1'b0;
        end
      end
    end
  end

  // Rules
  localparam int RULES = 14;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    START_IDLE,
    BUSY_AFTER_START,
    BUSY_UNTIL_DONE,
    IDLE_AFTER_DONE,
    DONE_BUSY,
    PICK_EXPECTED,
    DONE_AFTER_ALL,
    RESULTS_EXPECTED,
    WR_BUSY,
    WR_HANDLED,
    WR_FREE_ENTRY,
    WR_ONCE,
    WR_NOT_MORE,
    RECORDS_HIDDEN
  } rule_e;

  wire wr_in_table = alloc_wr_p && wr_entry < NM * S;
  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Start only when idle, busy until done
    broken[START_IDLE] = sched_alloc_start_p && alloc_busy;
    broken[BUSY_AFTER_START] = taken_q && !alloc_busy;
    broken[BUSY_UNTIL_DONE] = running_q && !alloc_busy;
    broken[IDLE_AFTER_DONE] = done_q && alloc_busy;
    broken[DONE_BUSY] = alloc_done_p && !alloc_busy;

    // Each failing memory of the mask handled once, and done only after all of them
    broken[PICK_EXPECTED] = alloc_pick && !(alloc_busy && 32'(alloc_pick_mem) < NM &&
        (expect_q & pick_onehot) != '0 && (handled_q & pick_onehot) == '0);
    broken[DONE_AFTER_ALL] = alloc_done_p && (expect_q & ~handled_q) != '0;
    broken[RESULTS_EXPECTED] = alloc_done_p && !(((alloc_new | alloc_unrep) & ~expect_q) == '0 &&
        (alloc_new & alloc_unrep) == '0);

    // Writes go to entries that are free in the table, once each, within the pass
    broken[WR_BUSY] = alloc_wr_p && !(alloc_busy && !alloc_done_p);
    broken[WR_HANDLED] = alloc_wr_p && !(32'(alloc_wr_mem) < NM && 32'(alloc_wr_spare) < S &&
        (handled_q & wr_onehot) != '0);
    broken[WR_FREE_ENTRY] = wr_in_table && (fuse_tab_valid[wr_entry] || start_valid_q[wr_entry]);
    broken[WR_ONCE] = wr_in_table && written_q[wr_entry];

    // No spare with MORE is given, and at the end every given spare's recorded fails are hidden
    broken[WR_NOT_MORE] = wr_in_table && lane_spare_tested[wr_entry] && lane_spare_more[wr_entry];
    broken[RECORDS_HIDDEN] = alloc_done_p && !records_hidden;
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
  else $error("hb_bira_alloc_chk: broken:%s", rule_names($sampled(broken)));

endmodule

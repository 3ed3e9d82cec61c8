// Allocator invariants: writes only to free entries, once each, and done after every memory
module hb_bira_alloc_chk (
    clk,
    rst_n,
    sched_alloc_start_p,
    sched_alloc_mask,
    lane_bira_fail,
    fuse_tab_valid,
    alloc_pick,
    alloc_pick_mem,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_busy,
    alloc_done_p,
    alloc_new,
    alloc_unrep
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int NM = HB_NMEM;
  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam logic [NM-1:0] MEM_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire sched_alloc_start_p;
  input wire [NM-1:0] sched_alloc_mask;
  input wire [NM-1:0] lane_bira_fail;
  input wire [NM*S-1:0] fuse_tab_valid;
  input wire alloc_pick;
  input wire [4:0] alloc_pick_mem;
  input wire alloc_wr_p;
  input wire [4:0] alloc_wr_mem;
  input wire [1:0] alloc_wr_spare;
  input wire alloc_busy;
  input wire alloc_done_p;
  input wire [NM-1:0] alloc_new;
  input wire [NM-1:0] alloc_unrep;

  // What the pass must handle, and what it has handled and written so far
  logic [NM-1:0] expect_q;
  logic [NM-1:0] handled_q;
  logic [NM*S-1:0] written_q;
  wire start_taken = sched_alloc_start_p && !alloc_busy;
  wire [31:0] wr_entry = 32'(alloc_wr_mem) * S + 32'(alloc_wr_spare);
  wire [NM-1:0] pick_onehot = MEM_ONE << alloc_pick_mem;
  wire [NM-1:0] wr_onehot = MEM_ONE << alloc_wr_mem;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q  <= '0;
      handled_q <= '0;
      written_q <= '0;
    end else if (start_taken) begin
      expect_q  <= sched_alloc_mask & lane_bira_fail;
      handled_q <= '0;
      written_q <= '0;
    end else begin
      if (alloc_pick) handled_q <= handled_q | pick_onehot;
      if (alloc_wr_p && wr_entry < NM * S) written_q[wr_entry] <= 1'b1;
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

  // Rules
  localparam int RULES = 12;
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
    WR_ONCE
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
    broken[WR_FREE_ENTRY] = wr_in_table && fuse_tab_valid[wr_entry];
    broken[WR_ONCE] = wr_in_table && written_q[wr_entry];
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

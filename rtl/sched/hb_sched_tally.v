// Pass count and results of the repair passes, per memory. After each allocation we sort
// the pass's memories into new entries, unrepairable, clean and retest, and in the next
// cycle we reduce and accumulate them. A memory whose pass 1 deferred pair-read fails is retested
// without a new entry and gets one pass more before it counts as unrepairable.
module hb_sched_tally (
    clk,
    rst_n,
    run_clear_p,
    session_clear_p,
    run_repair,
    retest_start_p,
    alloc_take_p,
    tally_reduce_p,
    clean_end_p,
    lane_act,
    alloc_new,
    alloc_unrep,
    lane_bira_fail,
    lane_bira_defer,
    pass_first,
    tally_retest_q,
    tally_any_new_q,
    tally_any_unrep_q,
    tally_any_retest_q,
    mem_unrep_q,
    mem_repaired_q
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam [HB_NMEM-1:0] MEM_NONE = {HB_NMEM{1'b0}};
  localparam [2:0] PASS_FIRST = 3'd1;
  localparam integer PASS_LIMIT_INT = HB_SPARE_ROWS + HB_SPARE_COLS + 1;
  localparam [2:0] PASS_LIMIT = PASS_LIMIT_INT[2:0];
  localparam [2:0] PASS_LIMIT_DEFER = PASS_LIMIT + 3'd1;

  input wire clk;
  input wire rst_n;
  input wire run_clear_p;
  input wire session_clear_p;
  input wire run_repair;
  input wire retest_start_p;
  input wire alloc_take_p;
  input wire tally_reduce_p;
  input wire clean_end_p;
  input wire [HB_NMEM-1:0] lane_act;
  input wire [HB_NMEM-1:0] alloc_new;
  input wire [HB_NMEM-1:0] alloc_unrep;
  input wire [HB_NMEM-1:0] lane_bira_fail;
  input wire [HB_NMEM-1:0] lane_bira_defer;
  output wire pass_first;
  output reg [HB_NMEM-1:0] tally_retest_q;
  output reg tally_any_new_q;
  output reg tally_any_unrep_q;
  output reg tally_any_retest_q;
  output reg [HB_NMEM-1:0] mem_unrep_q;
  output reg [HB_NMEM-1:0] mem_repaired_q;

  reg [2:0] pass_count_q;
  reg [HB_NMEM-1:0] mem_defer_q;
  reg [HB_NMEM-1:0] mem_entry_q;
  reg [HB_NMEM-1:0] tally_new_q;
  reg [HB_NMEM-1:0] tally_unrep_q;
  reg [HB_NMEM-1:0] tally_clean_q;

  // Last allowed pass of each memory
  wire pass_limit = pass_count_q == PASS_LIMIT;
  wire pass_limit_defer = pass_count_q == PASS_LIMIT_DEFER;
  wire [HB_NMEM-1:0] last_pass = {HB_NMEM{run_repair}} &
      (({HB_NMEM{pass_limit}} & ~mem_defer_q) | ({HB_NMEM{pass_limit_defer}} & mem_defer_q));

  wire [HB_NMEM-1:0] pass_unrep = lane_act & (alloc_unrep | (last_pass & lane_bira_fail));

  // Only pass 1 defers, and no memory runs past its last allowed pass, whatever the lanes
  // and the allocator report
  wire [HB_NMEM-1:0] pass_defer = lane_act & lane_bira_defer & {HB_NMEM{pass_first}};
  wire [HB_NMEM-1:0] pass_retest = ~pass_unrep & ~last_pass & (lane_act & alloc_new | pass_defer);

  assign pass_first = pass_count_q == PASS_FIRST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q <= PASS_FIRST;
      tally_new_q <= MEM_NONE;
      tally_unrep_q <= MEM_NONE;
      tally_clean_q <= MEM_NONE;
      tally_retest_q <= MEM_NONE;
      tally_any_new_q <= 1'b0;
      tally_any_unrep_q <= 1'b0;
      tally_any_retest_q <= 1'b0;
      mem_unrep_q <= MEM_NONE;
      mem_repaired_q <= MEM_NONE;
      mem_defer_q <= MEM_NONE;
      mem_entry_q <= MEM_NONE;
    end else begin
      if (run_clear_p) begin
        mem_unrep_q <= MEM_NONE;
        mem_repaired_q <= MEM_NONE;
      end

      if (session_clear_p) begin
        pass_count_q <= PASS_FIRST;
        mem_defer_q  <= MEM_NONE;
        mem_entry_q  <= MEM_NONE;
      end

      if (retest_start_p) pass_count_q <= pass_count_q + 3'd1;

      // Sort the pass. A deferred memory of pass 1 is retested even without a new entry,
      // and only a memory with an entry in the session can be repaired.
      if (alloc_take_p) begin
        tally_new_q <= lane_act & alloc_new;
        tally_unrep_q <= pass_unrep;
        tally_clean_q <= lane_act & ~lane_bira_fail & mem_entry_q;
        tally_retest_q <= pass_retest;
        mem_defer_q <= mem_defer_q | pass_defer;
      end

      // Reduce and accumulate
      if (tally_reduce_p) begin
        tally_any_new_q <= |tally_new_q;
        tally_any_unrep_q <= |tally_unrep_q;
        tally_any_retest_q <= |tally_retest_q;
        mem_unrep_q <= mem_unrep_q | tally_unrep_q;
        mem_repaired_q <= mem_repaired_q | tally_clean_q;
        mem_entry_q <= mem_entry_q | tally_new_q;
      end

      // A pass without any fail ends the session at once
      if (clean_end_p) mem_repaired_q <= mem_repaired_q | (lane_act & mem_entry_q);
    end
  end

endmodule

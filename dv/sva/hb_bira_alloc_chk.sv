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

  // Start only when idle, busy until done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_alloc_start_p |-> !alloc_busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken |=> alloc_busy);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_busy && !alloc_done_p |=> alloc_busy);

  a_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_done_p |=> !alloc_busy);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_done_p |-> alloc_busy);

  // Each failing memory of the mask handled once, and done only after all of them
  a_pick_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_pick |-> alloc_busy && 32'(alloc_pick_mem) < NM && (expect_q & pick_onehot) != '0 &&
      (handled_q & pick_onehot) == '0);

  a_done_after_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_done_p |-> (expect_q & ~handled_q) == '0);

  a_results_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_done_p |-> ((alloc_new | alloc_unrep) & ~expect_q) == '0 &&
      (alloc_new & alloc_unrep) == '0);

  // Writes go to entries that are free in the table, once each, within the pass
  a_wr_busy :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wr_p |-> alloc_busy && !alloc_done_p);

  a_wr_handled :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_wr_p |-> 32'(alloc_wr_mem) < NM && 32'(alloc_wr_spare) < S &&
      (handled_q & wr_onehot) != '0);

  a_wr_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_wr_p && wr_entry < NM * S |-> !fuse_tab_valid[wr_entry]);

  a_wr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_wr_p && wr_entry < NM * S |-> !written_q[wr_entry]);

endmodule

// Bound checks of the march sequencer
module hb_seq_chk (
    clk,
    rst_n,
    sched_seq_start_p,
    sched_seq_abort,
    lane_tag,
    seq_busy,
    seq_done_p,
    seq_aborted,
    seq_err_prog_p,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_fetch_valid_s1,
    seq_elem_s1
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input logic clk;
  input logic rst_n;
  input logic sched_seq_start_p;
  input logic sched_seq_abort;
  input logic [HB_NMEM-1:0] lane_tag;
  input logic seq_busy;
  input logic seq_done_p;
  input logic seq_aborted;
  input logic seq_err_prog_p;
  input logic seq_bc_start;
  input logic seq_bc_tag;
  input logic seq_bc_run;
  input logic seq_fetch_valid_s1;
  input logic [HB_EL_W-1:0] seq_elem_s1;

  logic chk_accept;
  logic chk_all_match;
  logic chk_pending;
  logic chk_first;
  logic chk_matched;
  logic chk_bad_seen;

  assign chk_accept = sched_seq_start_p && !seq_busy;
  assign chk_all_match = &(lane_tag ~^{HB_NMEM{seq_bc_tag}});

  // Run bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pending <= 1'b0;
      chk_first <= 1'b0;
      chk_matched <= 1'b1;
      chk_bad_seen <= 1'b0;
    end else begin
      if (chk_accept) chk_pending <= 1'b1;
      else if (seq_done_p) chk_pending <= 1'b0;

      if (chk_accept) chk_first <= 1'b1;
      else if (seq_bc_start) chk_first <= 1'b0;

      chk_matched <= seq_bc_start ? 1'b0 : (chk_matched | chk_all_match);

      // Parity is recomputed here from the fetched word, not taken from the check stage
      if (seq_done_p || chk_accept) chk_bad_seen <= 1'b0;
      else if (seq_fetch_valid_s1 && ^seq_elem_s1) chk_bad_seen <= 1'b1;
    end
  end

  // Barrier
  a_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bc_start && !chk_first |-> chk_matched)
  else $error("seq_bc_start before every lane reported the previous tag");

  a_tag_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bc_start == (seq_bc_tag != $past(
      seq_bc_tag
  )))
  else $error("seq_bc_tag must toggle with each start and only then");

  // Broadcast only inside a run
  a_start_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bc_start |->
      seq_busy && chk_pending && seq_bc_run)
  else $error("seq_bc_start outside a run");

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bc_start |=> !seq_bc_start)
  else $error("seq_bc_start longer than one cycle");

  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_abort && seq_busy |=>
      !seq_bc_start)
  else $error("element broadcast after an abort request");

  // One done per start
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) seq_done_p |-> chk_pending)
  else $error("seq_done_p without a run");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) chk_accept |-> !chk_pending)
  else $error("run accepted before the previous one finished");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_done_p |=> !seq_done_p)
  else $error("seq_done_p longer than one cycle");

  // Program errors
  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) seq_err_prog_p |-> seq_done_p)
  else $error("seq_err_prog_p without seq_done_p");

  a_no_start_after_parity :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bc_start |-> !chk_bad_seen)
  else $error("element broadcast after a parity error");

  a_parity_reported :
  assert property (@(posedge clk) disable iff (!rst_n) seq_done_p && chk_bad_seen &&
      !seq_aborted |-> seq_err_prog_p)
  else $error("parity error not reported");

endmodule

// Invariants of the diagnosis log
module hb_log_chk (
    clk,
    rst_n,
    sched_clr_p,
    log_act_q,
    lane_take,
    rec_fail_s2,
    slot_valid_q,
    log_count_q,
    log_next_q,
    log_write,
    free_req_q,
    free_hot,
    log_wait_q,
    log_err_q
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire [HB_NMEM-1:0] log_act_q;
  input wire [HB_NMEM-1:0] lane_take;
  input wire rec_fail_s2;
  input wire [HB_LOG_DEPTH-1:0] slot_valid_q;
  input wire [HB_LS_COUNT_W-1:0] log_count_q;
  input wire [HB_LOG_SEQ_W-1:0] log_next_q;
  input wire log_write;
  input wire free_req_q;
  input wire [HB_LOG_DEPTH-1:0] free_hot;
  input wire log_wait_q;
  input wire log_err_q;

  // No fail is dropped
  a_slot_for_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fail_s2 && !sched_clr_p |-> log_write)
  else $error("hb_log_chk: a failing record found every slot valid");

  a_one_session_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(log_act_q));

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_take));

  // Bookkeeping
  a_count_valid :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_count_q) == $countones(
      slot_valid_q
  ));

  a_next_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      sched_clr_p
  ) |-> log_next_q == $past(
      log_next_q
  ) + HB_LOG_SEQ_W'($past(
      log_write
  )));

  a_free_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      free_hot
  ) && (free_req_q || free_hot == '0));

  a_err_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) log_err_q |-> $past(
      free_req_q && free_hot == '0
  ));

  a_wait_full :
  assert property (@(posedge clk) disable iff (!rst_n) log_wait_q |-> $past(&slot_valid_q));

  // A held lane has no read in flight, so a freed slot stays free long enough for LOG_WAIT
  // to fall
  a_wait_falls :
  assert property (@(posedge clk) disable iff (!rst_n) free_hot != '0 |-> ##2 !log_wait_q);

endmodule

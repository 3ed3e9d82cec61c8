// Scheduler invariants: one engine client, windows before a session, request and grant order,
// repair steps one at a time
module hb_sched_chk (
    clk,
    rst_n,
    seq_busy,
    lane_window,
    own_gnt,
    sched_seq_start_p,
    sched_seq_alg,
    sched_seq_ustart,
    sched_seq_abort,
    sched_log_en,
    sched_bira_en,
    sched_lane_act,
    sched_por_tm,
    sched_req,
    sched_busy,
    sched_done,
    sched_owner,
    sched_ready,
    sched_session,
    sched_fuse_load_p,
    sched_chain_start_p,
    sched_alloc_start_p,
    sched_alloc_mask,
    sched_mem_unrep,
    sched_mem_repaired,
    alloc_busy,
    rchain_busy
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_busy;
  input wire [HB_NMEM-1:0] lane_window;
  input wire [HB_NMEM-1:0] own_gnt;
  input wire sched_seq_start_p;
  input wire [HB_RUN_ALG_W-1:0] sched_seq_alg;
  input wire [HB_PROG_AW-1:0] sched_seq_ustart;
  input wire sched_seq_abort;
  input wire sched_log_en;
  input wire sched_bira_en;
  input wire [HB_NMEM-1:0] sched_lane_act;
  input wire sched_por_tm;
  input wire [HB_NMEM-1:0] sched_req;
  input wire sched_busy;
  input wire sched_done;
  input wire [1:0] sched_owner;
  input wire sched_ready;
  input wire [HB_NMEM-1:0] sched_session;
  input wire sched_fuse_load_p;
  input wire sched_chain_start_p;
  input wire sched_alloc_start_p;
  input wire [HB_NMEM-1:0] sched_alloc_mask;
  input wire [HB_NMEM-1:0] sched_mem_unrep;
  input wire [HB_NMEM-1:0] sched_mem_repaired;
  input wire alloc_busy;
  input wire rchain_busy;

  wire owner_runs = (sched_owner == HB_OWN_POR) || (sched_owner == HB_OWN_MFG);

  // One client at a time
  a_owner_through_none :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      sched_owner
  ) |-> ($past(
      sched_owner
  ) == HB_OWN_NONE) || (sched_owner == HB_OWN_NONE));

  a_busy_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sched_busy |-> owner_runs);

  a_start_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_start_p |-> owner_runs);

  a_abort_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_abort |-> owner_runs);

  a_req_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (|sched_req) |-> (sched_owner == HB_OWN_MFG));

  a_por_tm_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sched_por_tm |-> (sched_owner == HB_OWN_POR));

  // Power-on holds every lane in test mode until ready
  a_por_tm_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !sched_ready |-> sched_por_tm);

  a_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ready |=> sched_ready && !sched_por_tm);

  // A session starts only on memories whose windows are set
  a_start_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_start_p |-> sched_por_tm || ((sched_lane_act & ~lane_window) == '0));

  a_start_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_start_p |-> (sched_lane_act != '0));

  a_start_single :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_start_p |=> !sched_seq_start_p);

  // Requests stay inside the session and never rise over a grant. A retest runs on part of
  // the session while every window of the session stays open.
  a_req_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_req & ~sched_session) == '0);

  a_lanes_in_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_start_p && !sched_por_tm |-> (sched_lane_act & ~sched_session) == '0);

  a_req_after_gnt_low :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_req & ~$past(
      sched_req
  ) & $past(
      own_gnt
  )) == '0);

  // Session settings hold while the sequencer runs
  a_session_stable :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy |-> $stable(
      sched_lane_act
  ) && $stable(
      sched_seq_alg
  ) && $stable(
      sched_seq_ustart
  ) && $stable(
      sched_log_en
  ) && $stable(
      sched_bira_en
  ));

  // Fuse load, allocation and broadcast never overlap a pass or each other
  a_alloc_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_start_p |-> !seq_busy && !alloc_busy && !rchain_busy && owner_runs &&
      (sched_alloc_mask != '0));

  a_chain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_chain_start_p |-> !seq_busy && !alloc_busy && !rchain_busy);

  a_load_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_fuse_load_p |-> !seq_busy && !rchain_busy &&
      ((sched_owner == HB_OWN_POR) || (sched_owner == HB_OWN_NONE)));

  a_seq_start_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_start_p |-> !alloc_busy);

  // A memory is never both repaired and unrepairable
  a_unrep_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_mem_unrep & sched_mem_repaired) == '0);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_done |-> !sched_busy);

endmodule

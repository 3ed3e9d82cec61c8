// Four-phase request/acknowledge rules of one crossing, checked in both clock domains
module hb_xing_chk #(
    parameter int PAYLOAD_W  = 8,
    parameter int RESPONSE_W = 8
) (
    input logic                  tx_clk,
    input logic                  tx_rst_n,
    input logic                  rx_clk,
    input logic                  rx_rst_n,
    input logic                  xing_req,
    input logic [ PAYLOAD_W-1:0] xing_payload,
    input logic                  xing_ack,
    input logic [RESPONSE_W-1:0] xing_response,
    input logic                  xing_link,
    input logic                  tx_ack_sync,
    input logic                  tx_link_sync,
    input logic                  rx_req_sync,
    input logic                  rx_echo_sync,
    input logic                  tx_load,
    input logic                  rx_first_sight,
    input logic                  rx_idle,
    input logic                  rx_pending,
    input logic [ PAYLOAD_W-1:0] rx_payload
);

  // Requests loaded by the sender, and the one the receiver latched last. Neither is reset,
  // so a request withdrawn by a reset stays counted.
  int loads;
  int seen;
  initial begin
    loads = 0;
    seen  = -1;
  end
  always @(posedge tx_clk) if (tx_load) loads <= loads + 1;
  always @(posedge rx_clk) if (rx_first_sight) seen <= loads;

  // The latched request that the last acknowledge was raised for. It is taken on the
  // acknowledge itself, because a BIST reset can drop it between two edges of clk.
  int acked;
  initial acked = -1;
  always @(posedge xing_ack) acked <= seen;


  // Sender side
  a_req_held_until_ack :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      xing_req && !tx_ack_sync && tx_link_sync |=> xing_req);

  a_req_drops_for_a_reason :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) $fell(
      xing_req
  ) |-> $past(
      tx_ack_sync || !tx_link_sync
  ));

  a_no_req_before_ack_low :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) $rose(
      xing_req
  ) |-> $past(
      !tx_ack_sync
  ));

  a_payload_stable_tx :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) xing_req && $past(
      xing_req
  ) |-> $stable(
      xing_payload
  ));

  // Receiver side
  a_ack_only_after_req :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $rose(
      xing_ack
  ) |-> $past(
      rx_req_sync
  ));

  a_ack_held_until_req_low :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) xing_ack && rx_req_sync |=> xing_ack);

  a_response_stable :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) xing_ack && $past(
      xing_ack
  ) |-> $stable(
      xing_response
  ));

  // The sender must not reload while the receiver may still be sampling, a sender reset
  // included
  a_payload_stable_rx :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_req_sync && $past(
      rx_req_sync
  ) |-> $stable(
      xing_payload
  ));

  a_link_up_on_clean_sender :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $rose(
      xing_link
  ) |-> $past(
      !rx_echo_sync && !rx_req_sync
  ));

  // Exactly once, with its own payload and its own response
  a_latched_once :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_first_sight |-> seen != loads);

  a_payload_delivered :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_pending |-> rx_payload == xing_payload);

  a_done_own_request :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) xing_req && tx_ack_sync |-> seen == loads);

  a_response_for_waiting :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) xing_req && tx_ack_sync |-> acked == loads);

  // Bounded legs: the receiver holds a new request within 3 of its edges, and the sender sees
  // the acknowledge within 2 of its own
  a_seen_within_3 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $rose(
      xing_req
  ) && xing_link && rx_idle |-> ##[1:3] (rx_pending || !xing_req || !xing_link));

  a_ack_within_2 :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) $rose(
      xing_ack
  ) && xing_req |-> ##[1:2] (tx_ack_sync || !xing_req));

  c_request_withdrawn :
  cover property (@(posedge tx_clk) disable iff (!tx_rst_n) $fell(xing_req) && $past(!tx_ack_sync));

endmodule

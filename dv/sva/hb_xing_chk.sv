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

  // Rules of both domains
  localparam int RULES = 15;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    a_req_held_until_ack,
    a_req_drops_for_a_reason,
    a_no_req_before_ack_low,
    a_payload_stable_tx,
    a_ack_only_after_req,
    a_ack_held_until_req_low,
    a_response_stable,
    a_payload_stable_rx,
    a_link_up_on_clean_sender,
    a_latched_once,
    a_payload_delivered,
    a_done_own_request,
    a_response_for_waiting,
    a_seen_within_3,
    a_ack_within_2
  } rule_e;

  function automatic string rule_names(logic [RULES-1:0] rules);
    string names = "";
    rule_e rule;
    for (int index = 0; index < RULES; index++) begin
      rule = rule_e'(index);
      if (rules[index]) names = {names, " ", rule.name()};
    end
    return names;
  endfunction

  // Sender domain, one edge back
  logic req_tx_past;
  logic ack_tx_past;
  logic ack_sync_past;
  logic link_sync_past;
  logic [PAYLOAD_W-1:0] payload_tx_past;

  always @(posedge tx_clk) begin
    req_tx_past <= xing_req;
    ack_tx_past <= xing_ack;
    ack_sync_past <= tx_ack_sync;
    link_sync_past <= tx_link_sync;
    payload_tx_past <= xing_payload;
  end

  // Sender checks still open from earlier edges: a request that must stay up, and an
  // acknowledge that rose over the request one and two edges ago and has not been seen yet.
  // A sender reset drops them, as it drops the attempts.
  wire ack_rose = xing_ack && !ack_tx_past && xing_req;
  wire ack_seen = tx_ack_sync || !xing_req;
  logic req_hold_q;
  logic [1:0] ack_wait_q;

  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      req_hold_q <= 1'b0;
      ack_wait_q <= 2'b00;
    end else begin
      req_hold_q <= xing_req && !tx_ack_sync && tx_link_sync;
      ack_wait_q <= {ack_wait_q[0] && !ack_seen, ack_rose};
    end
  end

  logic [RULES-1:0] tx_broken;

  always_comb begin
    tx_broken = '0;
    tx_broken[a_req_held_until_ack] = req_hold_q && !xing_req;
    tx_broken[a_req_drops_for_a_reason] = !xing_req && req_tx_past &&
        !(ack_sync_past || !link_sync_past);
    tx_broken[a_no_req_before_ack_low] = xing_req && !req_tx_past && ack_sync_past;
    tx_broken[a_payload_stable_tx] = xing_req && req_tx_past && xing_payload != payload_tx_past;

    // A done completes the request that was latched, with the response raised for it
    tx_broken[a_done_own_request] = xing_req && tx_ack_sync && seen != loads;
    tx_broken[a_response_for_waiting] = xing_req && tx_ack_sync && acked != loads;

    // The sender sees the acknowledge within 2 of its edges
    tx_broken[a_ack_within_2] = ack_wait_q[1] && !ack_seen;
  end

  a_tx_rules :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) tx_broken == '0)
  else $error("hb_xing_chk: broken on the sender side:%s", rule_names($sampled(tx_broken)));

  c_request_withdrawn :
  cover property (@(posedge tx_clk) disable iff (!tx_rst_n) $fell(xing_req) && $past(!tx_ack_sync));

  // Receiver domain, one edge back
  logic req_rx_past;
  logic ack_rx_past;
  logic req_sync_past;
  logic echo_sync_past;
  logic link_past;
  logic [RESPONSE_W-1:0] response_past;
  logic [PAYLOAD_W-1:0] payload_rx_past;

  always @(posedge rx_clk) begin
    req_rx_past <= xing_req;
    ack_rx_past <= xing_ack;
    req_sync_past <= rx_req_sync;
    echo_sync_past <= rx_echo_sync;
    link_past <= xing_link;
    response_past <= xing_response;
    payload_rx_past <= xing_payload;
  end

  // Receiver checks still open: an acknowledge that must stay up, and a new request on an
  // idle receiver one, two and three edges ago that it does not hold yet
  wire req_rose = xing_req && !req_rx_past && xing_link && rx_idle;
  wire req_seen = rx_pending || !xing_req || !xing_link;
  logic ack_hold_q;
  logic [2:0] req_wait_q;

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      ack_hold_q <= 1'b0;
      req_wait_q <= 3'b000;
    end else begin
      ack_hold_q <= xing_ack && rx_req_sync;
      req_wait_q <= {req_wait_q[1:0] & {2{!req_seen}}, req_rose};
    end
  end

  logic [RULES-1:0] rx_broken;

  always_comb begin
    rx_broken = '0;
    rx_broken[a_ack_only_after_req] = xing_ack && !ack_rx_past && !req_sync_past;
    rx_broken[a_ack_held_until_req_low] = ack_hold_q && !xing_ack;
    rx_broken[a_response_stable] = xing_ack && ack_rx_past && xing_response != response_past;

    // The sender must not reload while the receiver may still be sampling, a sender reset
    // included
    rx_broken[a_payload_stable_rx] = rx_req_sync && req_sync_past &&
        xing_payload != payload_rx_past;
    rx_broken[a_link_up_on_clean_sender] = xing_link && !link_past &&
        !(!echo_sync_past && !req_sync_past);

    // Exactly once, with its own payload
    rx_broken[a_latched_once] = rx_first_sight && seen == loads;
    rx_broken[a_payload_delivered] = rx_pending && rx_payload != xing_payload;

    // The receiver holds a new request within 3 of its edges
    rx_broken[a_seen_within_3] = req_wait_q[2] && !req_seen;
  end

  a_rx_rules :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_broken == '0)
  else $error("hb_xing_chk: broken on the receiver side:%s", rule_names($sampled(rx_broken)));

endmodule

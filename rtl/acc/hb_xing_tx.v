// Sending half of a four-phase request/acknowledge crossing. The front end starts a
// transfer only while request and acknowledge are both low, and the payload flops load
// only then, so they hold still for the whole time the receiver may sample them. The
// receiver's link level says whether the crossing is up, and a synchronized copy of the
// far domain's reset input says whether that domain is in reset, so after a far reset the
// front end can hold an access until the link is back. When the link drops with a request
// outstanding, the request is withdrawn and the front end sees an abort.
module hb_xing_tx (
    clk,
    rst_n,
    tx_start,
    tx_payload,
    tx_idle,
    tx_armed,
    tx_busy,
    tx_done,
    tx_abort,
    tx_link,
    tx_far_up,
    tx_response,
    xing_rst_n,
    xing_req,
    xing_payload,
    xing_ack,
    xing_response,
    xing_link,
    xing_echo
);
  parameter integer PAYLOAD_W = 8;
  parameter integer RESPONSE_W = 8;

  input wire clk;
  input wire rst_n;
  input wire tx_start;
  input wire [PAYLOAD_W-1:0] tx_payload;
  output wire tx_idle;
  output wire tx_armed;
  output wire tx_busy;
  output wire tx_done;
  output wire tx_abort;
  output wire tx_link;
  output wire tx_far_up;
  output wire [RESPONSE_W-1:0] tx_response;
  input wire xing_rst_n;
  output wire xing_req;
  output wire [PAYLOAD_W-1:0] xing_payload;
  input wire xing_ack;
  input wire [RESPONSE_W-1:0] xing_response;
  input wire xing_link;
  output wire xing_echo;

  wire tx_ack_sync;
  wire tx_link_sync;
  wire tx_far_rst_n;
  wire tx_far_up_sync;
  reg tx_armed_q;
  reg tx_req_q;
  reg tx_req_d1_q;
  reg tx_echo_q;
  reg [PAYLOAD_W-1:0] tx_payload_q;

  // Synchronizers
  // Acknowledge resets high, so a sender leaving reset arms only once it has seen the real
  // acknowledge low. That also proves both synchronizers have been flushed.
  hb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(xing_ack),
      .sync_out(tx_ack_sync)
  );

  hb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_link_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(xing_link),
      .sync_out(tx_link_sync)
  );

  // Far reset level
  // The far reset passes a reset synchronizer first, so a pulse of any width is caught, and
  // then a plain synchronizer, which takes away its asynchronous assertion. The second one
  // resets low and is flushed by the time tx_armed rises.
  hb_rst_sync u_far_rst_sync (
      .clk(clk),
      .rst_in_n(xing_rst_n),
      .rst_out_n(tx_far_rst_n)
  );

  hb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_far_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(tx_far_rst_n),
      .sync_out(tx_far_up_sync)
  );

  assign tx_idle  = tx_armed_q & ~tx_req_q & ~tx_ack_sync;
  assign tx_done  = tx_req_q & tx_ack_sync;
  assign tx_abort = tx_req_q & ~tx_ack_sync & ~tx_link_sync;
  wire tx_load = tx_start & tx_idle & tx_link_sync;

  // Handshake state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_armed_q  <= 1'b0;
      tx_req_q    <= 1'b0;
      tx_req_d1_q <= 1'b0;
    end else begin
      if (!tx_ack_sync) tx_armed_q <= 1'b1;

      if (tx_load) tx_req_q <= 1'b1;
      else if (tx_done | tx_abort) tx_req_q <= 1'b0;

      tx_req_d1_q <= tx_req_q;
    end
  end

  // Echo
  // The echo of a lost link falls two cycles after the request, so the receiver always sees
  // the withdrawn request low before it brings the link back up. A BIST reset sets the echo
  // at once and holds it until two edges after the release, when the link synchronizer
  // holds only samples taken since the reset. Otherwise a receiver leaving a reset shorter
  // than our clock period could raise its link on an old echo while we still see the link
  // up from before that reset.
  wire tx_echo_rst_n = rst_n & tx_far_rst_n;

  always @(posedge clk or negedge tx_echo_rst_n) begin
    if (!tx_echo_rst_n) tx_echo_q <= 1'b1;
    else tx_echo_q <= tx_link_sync | tx_req_q | tx_req_d1_q;
  end

  // Payload, no reset
  always @(posedge clk) begin
    if (tx_load) tx_payload_q <= tx_payload;
  end

  assign tx_armed = tx_armed_q;
  assign tx_busy = tx_req_q;
  assign tx_link = tx_link_sync;
  assign tx_far_up = tx_far_up_sync;
  assign tx_response = xing_response;
  assign xing_req = tx_req_q;
  assign xing_payload = tx_payload_q;
  assign xing_echo = tx_echo_q;

endmodule

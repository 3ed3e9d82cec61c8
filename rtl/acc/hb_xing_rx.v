// Receiving half of a four-phase request/acknowledge crossing, in the BIST domain. The
// payload is latched in the cycle the synchronized request is first seen and then waits
// for the arbiter. The response is loaded together with the acknowledge and holds until
// the request has dropped. After its own reset the receiver keeps the link low until the
// sender has seen it low and has no request up, so a request raised before the reset is
// never served. A request withdrawn by a sender reset is finished or dropped without an
// acknowledge.
module hb_xing_rx (
    clk,
    rst_n,
    xing_req,
    xing_payload,
    xing_ack,
    xing_response,
    xing_link,
    xing_echo,
    rx_pending,
    rx_payload,
    rx_grant,
    rx_done,
    rx_response
);
  parameter integer PAYLOAD_W = 8;
  parameter integer RESPONSE_W = 8;

  input wire clk;
  input wire rst_n;
  input wire xing_req;
  input wire [PAYLOAD_W-1:0] xing_payload;
  output wire xing_ack;
  output wire [RESPONSE_W-1:0] xing_response;
  output wire xing_link;
  input wire xing_echo;
  output wire rx_pending;
  output wire [PAYLOAD_W-1:0] rx_payload;
  input wire rx_grant;
  input wire rx_done;
  input wire [RESPONSE_W-1:0] rx_response;

  localparam [1:0] RX_IDLE = 2'd0;
  localparam [1:0] RX_PEND = 2'd1;
  localparam [1:0] RX_SERVE = 2'd2;
  localparam [1:0] RX_ACK = 2'd3;

  wire rx_req_sync;
  wire rx_echo_sync;
  reg [1:0] rx_state_q;
  reg rx_link_q;
  reg rx_ack_q;
  reg rx_withdrawn_q;
  reg [PAYLOAD_W-1:0] rx_payload_q;
  reg [RESPONSE_W-1:0] rx_response_q;

  // Synchronizers
  hb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(xing_req),
      .sync_out(rx_req_sync)
  );

  // Echo resets high so the link cannot come up on an unflushed synchronizer
  hb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_echo_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(xing_echo),
      .sync_out(rx_echo_sync)
  );

  wire rx_first_sight = (rx_state_q == RX_IDLE) & rx_link_q & rx_req_sync;

  // Handshake state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state_q <= RX_IDLE;
      rx_link_q <= 1'b0;
      rx_ack_q <= 1'b0;
      rx_withdrawn_q <= 1'b0;
    end else begin
      if (!rx_echo_sync && !rx_req_sync) rx_link_q <= 1'b1;

      // A request that drops before its acknowledge comes from a sender reset. Its access
      // still finishes, but it is not acknowledged, so a later request can never take its
      // response for its own.
      if (rx_state_q == RX_IDLE) rx_withdrawn_q <= 1'b0;
      else if (!rx_req_sync && !rx_ack_q) rx_withdrawn_q <= 1'b1;

      case (rx_state_q)
        RX_IDLE: begin
          if (rx_first_sight) rx_state_q <= RX_PEND;
        end
        RX_PEND: begin
          if (rx_grant) rx_state_q <= RX_SERVE;
          else if (!rx_req_sync) rx_state_q <= RX_IDLE;
        end
        RX_SERVE: begin
          if (rx_done) begin
            rx_ack_q   <= rx_req_sync & ~rx_withdrawn_q;
            rx_state_q <= (rx_req_sync & ~rx_withdrawn_q) ? RX_ACK : RX_IDLE;
          end
        end
        default: begin
          if (!rx_req_sync) begin
            rx_ack_q   <= 1'b0;
            rx_state_q <= RX_IDLE;
          end
        end
      endcase
    end
  end

  // Payload and response, no reset
  always @(posedge clk) begin
    if (rx_first_sight) rx_payload_q <= xing_payload;
    if ((rx_state_q == RX_SERVE) && rx_done) rx_response_q <= rx_response;
  end

  assign rx_pending = rx_state_q == RX_PEND;
  assign rx_payload = rx_payload_q;
  assign xing_ack = rx_ack_q;
  assign xing_response = rx_response_q;
  assign xing_link = rx_link_q;

endmodule

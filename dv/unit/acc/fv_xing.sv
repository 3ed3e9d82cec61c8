// Formal harness of one crossing, hb_xing_tx and hb_xing_rx, on two free clocks
module fv_xing (
    tx_clk,
    tx_rst_in_n,
    rx_clk,
    rx_rst_in_n,
    tx_start,
    tx_data,
    rx_grant,
    rx_done,
    rx_data
);
  localparam integer TAG_W = 2;
  localparam integer DATA_W = 3;
  localparam integer PAYLOAD_W = TAG_W + DATA_W;
  localparam integer RESPONSE_W = PAYLOAD_W;

  input wire tx_clk;
  input wire tx_rst_in_n;
  input wire rx_clk;
  input wire rx_rst_in_n;
  input wire tx_start;
  input wire [DATA_W-1:0] tx_data;
  input wire rx_grant;
  input wire rx_done;
  input wire [DATA_W-1:0] rx_data;

  wire tx_idle;
  wire tx_armed;
  wire tx_busy;
  wire tx_done;
  wire tx_abort;
  wire tx_link;
  wire tx_far_up;
  wire [RESPONSE_W-1:0] tx_response;
  wire xing_req;
  wire [PAYLOAD_W-1:0] xing_payload;
  wire xing_ack;
  wire [RESPONSE_W-1:0] xing_response;
  wire xing_link;
  wire xing_echo;
  wire rx_pending;
  wire [PAYLOAD_W-1:0] rx_payload;
  wire [RESPONSE_W-1:0] rx_response;

  // Each domain's reset passes its own reset synchronizer, as in the access block, and the
  // sender sees the raw reset of the receiving domain
  wire tx_rst_n;
  wire rx_rst_n;
  wire rx_rst_raw_n;

`ifdef FV_RESET_HOLD
  // The receiving domain's reset moves only on sender edges and is held for FV_RESET_HOLD
  // of them
  reg fv_rx_rst_q = 1'b0;
  reg [2:0] fv_hold_q = 3'd0;
  always @(posedge tx_clk) begin
    if (!fv_rx_rst_q && fv_hold_q < `FV_RESET_HOLD) begin
      fv_hold_q <= fv_hold_q + 3'd1;
    end else begin
      fv_rx_rst_q <= rx_rst_in_n;
      fv_hold_q   <= 3'd0;
    end
  end
  assign rx_rst_raw_n = fv_rx_rst_q;
`else
  assign rx_rst_raw_n = rx_rst_in_n;
`endif

  hb_rst_sync u_tx_rst (
      .clk(tx_clk),
      .rst_in_n(tx_rst_in_n),
      .rst_out_n(tx_rst_n)
  );

  hb_rst_sync u_rx_rst (
      .clk(rx_clk),
      .rst_in_n(rx_rst_raw_n),
      .rst_out_n(rx_rst_n)
  );

  // Each payload carries a tag that steps with every request
  reg [TAG_W-1:0] fv_tag_q;
  wire [PAYLOAD_W-1:0] tx_payload = {fv_tag_q, tx_data};

  hb_xing_tx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_tx (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .tx_start(tx_start),
      .tx_payload(tx_payload),
      .tx_idle(tx_idle),
      .tx_armed(tx_armed),
      .tx_busy(tx_busy),
      .tx_done(tx_done),
      .tx_abort(tx_abort),
      .tx_link(tx_link),
      .tx_far_up(tx_far_up),
      .tx_response(tx_response),
      .xing_rst_n(rx_rst_raw_n),
      .xing_req(xing_req),
      .xing_payload(xing_payload),
      .xing_ack(xing_ack),
      .xing_response(xing_response),
      .xing_link(xing_link),
      .xing_echo(xing_echo)
  );

  hb_xing_rx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_rx (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .xing_req(xing_req),
      .xing_payload(xing_payload),
      .xing_ack(xing_ack),
      .xing_response(xing_response),
      .xing_link(xing_link),
      .xing_echo(xing_echo),
      .rx_pending(rx_pending),
      .rx_payload(rx_payload),
      .rx_grant(rx_grant),
      .rx_done(rx_done),
      .rx_response(rx_response)
  );

  // Both resets in the first step. The steady task releases them for good, the reset task
  // lets either domain reset again at any time.
  reg fv_tx_first = 1'b1;
  reg fv_rx_first = 1'b1;
  always @(posedge tx_clk) fv_tx_first <= 1'b0;
  always @(posedge rx_clk) fv_rx_first <= 1'b0;
  wire fv_first = fv_tx_first || fv_rx_first;
  reg  fv_tx_up_q = 1'b0;
  reg  fv_rx_up_q = 1'b0;
  always @(*) begin
    if (fv_tx_first) assume (!tx_rst_in_n);
    if (fv_rx_first) assume (!rx_rst_in_n);
`ifndef FV_RESETS
    if (fv_tx_up_q) assume (tx_rst_in_n);
    if (fv_rx_up_q) assume (rx_rst_in_n);
`endif
  end
  always @(posedge tx_clk) if (tx_rst_in_n) fv_tx_up_q <= 1'b1;
  always @(posedge rx_clk) if (rx_rst_in_n) fv_rx_up_q <= 1'b1;

`ifdef FV_RESETS
  // The sending clock runs no faster than the receiving one, so every sender edge follows
  // at least one receiver edge
  reg fv_tx_tick_q = 1'b0;
  reg fv_rx_tick_q = 1'b0;
  always @(posedge tx_clk) begin
    if (!fv_tx_first) assume (fv_rx_tick_q == fv_tx_tick_q);
    fv_tx_tick_q <= !fv_tx_tick_q;
  end
  always @(posedge rx_clk) fv_rx_tick_q <= fv_tx_tick_q;

`endif

  // Sender: the front ends start only while the far domain is out of reset, and a load is a
  // start taken while idle with the link up
  always @(*) if (tx_start) assume (tx_far_up);
  wire fv_load = tx_start && tx_idle && tx_link;
  reg [PAYLOAD_W-1:0] fv_sent_payload_q;
  reg [1:0] fv_sent_q;
  always @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      fv_tag_q <= {TAG_W{1'b0}};
    end else if (fv_load) begin
      fv_tag_q <= fv_tag_q + 1'b1;
    end
  end

  // The counts and the last payload survive a sender reset, so a request it withdrew stays
  // counted
  always @(posedge tx_clk) begin
    if (fv_tx_first) begin
      fv_sent_q <= 2'd0;
    end else if (tx_rst_n && fv_load) begin
      fv_sent_q <= fv_sent_q + 2'd1;
      fv_sent_payload_q <= tx_payload;
    end
  end

  // Receiver: a server that answers each granted request once, with a response made from
  // the payload it was handed
  reg fv_serving_q;
  reg [1:0] fv_seen_q;
  reg [1:0] fv_served_q;
  reg [PAYLOAD_W-1:0] fv_seen_payload_q;
  reg fv_pending_q;
  wire fv_seen = rx_pending && !fv_pending_q;

  always @(*) begin
    if (!rx_pending) assume (!rx_grant);
    if (!fv_serving_q) assume (!rx_done);
  end
  assign rx_response = {rx_payload[PAYLOAD_W-1:DATA_W], rx_payload[DATA_W-1:0] ^ rx_data};

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      fv_serving_q <= 1'b0;
      fv_pending_q <= 1'b0;
    end else begin
      fv_pending_q <= rx_pending;
      if (rx_pending && rx_grant) fv_serving_q <= 1'b1;
      else if (rx_done) fv_serving_q <= 1'b0;
    end
  end

  reg [RESPONSE_W-1:0] fv_answer_q;
  always @(posedge rx_clk) begin
    if (fv_rx_first) begin
      fv_seen_q   <= 2'd0;
      fv_served_q <= 2'd0;
    end else if (rx_rst_n) begin
      if (fv_seen) begin
        fv_seen_q <= fv_seen_q + 2'd1;
        fv_seen_payload_q <= rx_payload;
      end
      if (fv_serving_q && rx_done) begin
        fv_served_q <= fv_served_q + 2'd1;
        fv_answer_q <= rx_response;
      end
    end
  end

  // Edges of each clock from the rising request to the receiver's first sight, and from the
  // rising acknowledge to the falling request
  reg [2:0] fv_rx_edges_q;
  reg [2:0] fv_tx_edges_q;
  reg fv_taken_q;
  always @(posedge rx_clk) begin
    if (!xing_req) fv_taken_q <= 1'b0;
    else if (rx_pending) fv_taken_q <= 1'b1;
    if (!xing_req || rx_pending || fv_taken_q || !rx_rst_n) fv_rx_edges_q <= 3'd0;
    else if (fv_rx_edges_q != 3'd7) fv_rx_edges_q <= fv_rx_edges_q + 3'd1;
  end
  always @(posedge tx_clk) begin
    if (!xing_ack || !xing_req || !tx_rst_n) fv_tx_edges_q <= 3'd0;
    else if (fv_tx_edges_q != 3'd7) fv_tx_edges_q <= fv_tx_edges_q + 3'd1;
  end

  always @(*) begin
    if (!fv_first && tx_rst_n && rx_rst_n) begin
      // Every done answers its own request
      if (tx_done)
        assert (tx_response == fv_answer_q && fv_answer_q[PAYLOAD_W-1:DATA_W] ==
                           fv_sent_payload_q[PAYLOAD_W-1:DATA_W]);
`ifndef FV_RESETS
      // Exactly once, in order, with the payload that was sent
      assert (fv_sent_q == fv_seen_q || fv_sent_q == fv_seen_q + 2'd1);
      assert (fv_seen_q == fv_served_q || fv_seen_q == fv_served_q + 2'd1);
      if (rx_pending || fv_serving_q) assert (rx_payload == fv_sent_payload_q);
      if (tx_done) assert (fv_served_q == fv_sent_q);
      assert (!tx_abort);

      // Bounded legs: the receiver sees a request within 3 of its edges, and the sender
      // sees the acknowledge within 3 of its own
      assert (fv_rx_edges_q <= 3'd3);
      assert (fv_tx_edges_q <= 3'd3);
`endif
    end
  end

endmodule

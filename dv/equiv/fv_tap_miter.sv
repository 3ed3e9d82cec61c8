// Clean and faulty TAP side by side, each behind its own reset synchronizer and crossing
// sender as in hb_acc, from a TAP reset on
module fv_tap_miter (
    tck,
    trst_n,
    tms,
    tdi,
    xing_rst_n,
    xing_ack,
    xing_response,
    xing_link
);
  `include "hb_defs.vh"

  localparam integer WORD_AW = HB_REG_AW - 2;
  localparam integer PAYLOAD_W = 1 + WORD_AW + 4 + 32;
  localparam integer RESPONSE_W = 1 + 32;

  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  input wire xing_rst_n;
  input wire xing_ack;
  input wire [RESPONSE_W-1:0] xing_response;
  input wire xing_link;

  // Clean copy
  wire gold_rst_n;
  wire gold_tdo;
  wire gold_tdo_en;
  wire gold_start;
  wire [PAYLOAD_W-1:0] gold_payload;
  wire gold_idle;
  wire gold_armed;
  wire gold_busy;
  wire gold_done;
  wire gold_abort;
  wire gold_link;
  wire gold_far_up;
  wire [RESPONSE_W-1:0] gold_response;
  wire gold_req;
  wire [PAYLOAD_W-1:0] gold_xing_payload;
  wire gold_echo;

  hb_rst_sync u_gold_rst_sync (
      .clk(tck),
      .rst_in_n(trst_n),
      .rst_out_n(gold_rst_n)
  );

  hb_tap_gold gold (
      .clk(tck),
      .rst_n(gold_rst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(gold_tdo),
      .tdo_en(gold_tdo_en),
      .tx_start(gold_start),
      .tx_payload(gold_payload),
      .tx_idle(gold_idle),
      .tx_armed(gold_armed),
      .tx_busy(gold_busy),
      .tx_done(gold_done),
      .tx_abort(gold_abort),
      .tx_link(gold_link),
      .tx_far_up(gold_far_up),
      .tx_response(gold_response)
  );

  hb_xing_tx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_gold_tx (
      .clk(tck),
      .rst_n(gold_rst_n),
      .tx_start(gold_start),
      .tx_payload(gold_payload),
      .tx_idle(gold_idle),
      .tx_armed(gold_armed),
      .tx_busy(gold_busy),
      .tx_done(gold_done),
      .tx_abort(gold_abort),
      .tx_link(gold_link),
      .tx_far_up(gold_far_up),
      .tx_response(gold_response),
      .xing_rst_n(xing_rst_n),
      .xing_req(gold_req),
      .xing_payload(gold_xing_payload),
      .xing_ack(xing_ack),
      .xing_response(xing_response),
      .xing_link(xing_link),
      .xing_echo(gold_echo)
  );

  // Faulty copy
  wire gate_rst_n;
  wire gate_tdo;
  wire gate_tdo_en;
  wire gate_start;
  wire [PAYLOAD_W-1:0] gate_payload;
  wire gate_idle;
  wire gate_armed;
  wire gate_busy;
  wire gate_done;
  wire gate_abort;
  wire gate_link;
  wire gate_far_up;
  wire [RESPONSE_W-1:0] gate_response;
  wire gate_req;
  wire [PAYLOAD_W-1:0] gate_xing_payload;
  wire gate_echo;

  hb_rst_sync u_gate_rst_sync (
      .clk(tck),
      .rst_in_n(trst_n),
      .rst_out_n(gate_rst_n)
  );

  hb_tap_gate gate (
      .clk(tck),
      .rst_n(gate_rst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(gate_tdo),
      .tdo_en(gate_tdo_en),
      .tx_start(gate_start),
      .tx_payload(gate_payload),
      .tx_idle(gate_idle),
      .tx_armed(gate_armed),
      .tx_busy(gate_busy),
      .tx_done(gate_done),
      .tx_abort(gate_abort),
      .tx_link(gate_link),
      .tx_far_up(gate_far_up),
      .tx_response(gate_response)
  );

  hb_xing_tx #(
      .PAYLOAD_W (PAYLOAD_W),
      .RESPONSE_W(RESPONSE_W)
  ) u_gate_tx (
      .clk(tck),
      .rst_n(gate_rst_n),
      .tx_start(gate_start),
      .tx_payload(gate_payload),
      .tx_idle(gate_idle),
      .tx_armed(gate_armed),
      .tx_busy(gate_busy),
      .tx_done(gate_done),
      .tx_abort(gate_abort),
      .tx_link(gate_link),
      .tx_far_up(gate_far_up),
      .tx_response(gate_response),
      .xing_rst_n(xing_rst_n),
      .xing_req(gate_req),
      .xing_payload(gate_xing_payload),
      .xing_ack(xing_ack),
      .xing_response(xing_response),
      .xing_link(xing_link),
      .xing_echo(gate_echo)
  );

  // TAP reset in the first step, every input free after it
  reg fv_first = 1'b1;
  reg fv_loaded = 1'b0;

  always @($global_clock) begin
    fv_first <= 1'b0;
    if (gold_req) fv_loaded <= 1'b1;
  end

  always @(*) if (fv_first) assume (!trst_n);

  // The payload flops of the sender have no reset, and the receiver only reads them once a
  // request has loaded them, so they are compared from the first request on
  always @(*) begin
    if (!fv_first) begin
      assert (gold_tdo == gate_tdo);
      assert (gold_tdo_en == gate_tdo_en);
      assert (gold_req == gate_req);
      assert (gold_echo == gate_echo);
      if (fv_loaded || gold_req) assert (gold_xing_payload == gate_xing_payload);
    end
  end

endmodule

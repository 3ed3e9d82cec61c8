// Binds the APB and crossing checkers into the access unit
bind hb_apb hb_apb_chk u_hb_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pstrb(pstrb),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .tx_armed(tx_armed),
    .tx_link(tx_link),
    .tx_far_up(tx_far_up)
);

bind hb_acc hb_xing_chk #(
    .PAYLOAD_W (PAYLOAD_W),
    .RESPONSE_W(RESPONSE_W)
) u_tap_xing_chk (
    .tx_clk(tck),
    .tx_rst_n(tap_rst_n),
    .rx_clk(clk),
    .rx_rst_n(acc_rst_n),
    .xing_req(tap_xing_req),
    .xing_payload(tap_xing_payload),
    .xing_ack(tap_xing_ack),
    .xing_response(tap_xing_response),
    .xing_link(tap_xing_link),
    .tx_ack_sync(u_tap_tx.tx_ack_sync),
    .tx_link_sync(u_tap_tx.tx_link_sync),
    .rx_req_sync(u_tap_rx.rx_req_sync),
    .rx_echo_sync(u_tap_rx.rx_echo_sync),
    .tx_load(u_tap_tx.tx_load),
    .rx_first_sight(u_tap_rx.rx_first_sight),
    .rx_idle(u_tap_rx.rx_state_q == 2'd0),
    .rx_pending(u_tap_rx.rx_pending),
    .rx_payload(u_tap_rx.rx_payload)
);

bind hb_acc hb_xing_chk #(
    .PAYLOAD_W (PAYLOAD_W),
    .RESPONSE_W(RESPONSE_W)
) u_apb_xing_chk (
    .tx_clk(pclk),
    .tx_rst_n(apb_rst_n),
    .rx_clk(clk),
    .rx_rst_n(acc_rst_n),
    .xing_req(apb_xing_req),
    .xing_payload(apb_xing_payload),
    .xing_ack(apb_xing_ack),
    .xing_response(apb_xing_response),
    .xing_link(apb_xing_link),
    .tx_ack_sync(u_apb_tx.tx_ack_sync),
    .tx_link_sync(u_apb_tx.tx_link_sync),
    .rx_req_sync(u_apb_rx.rx_req_sync),
    .rx_echo_sync(u_apb_rx.rx_echo_sync),
    .tx_load(u_apb_tx.tx_load),
    .rx_first_sight(u_apb_rx.rx_first_sight),
    .rx_idle(u_apb_rx.rx_state_q == 2'd0),
    .rx_pending(u_apb_rx.rx_pending),
    .rx_payload(u_apb_rx.rx_payload)
);

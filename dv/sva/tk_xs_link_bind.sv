// Binds the checkers into the link's frame transmitter and receiver
bind tk_xs_frame_tx tk_xs_link_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_frame(req_frame),
    .req_ready(req_ready),
    .tx_sent(tx_sent),
    .tx_busy(tx_busy),
    .tx_frame_start(tx_frame_start),
    .xs_tx(xs_tx),
    .phy_busy(phy_busy),
    .frame_len(frame_q.header.len)
);

bind tk_xs_frame_rx tk_xs_link_rx_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rx_clear_counts(rx_clear_counts),
    .rx_frame_valid(rx_frame_valid),
    .rx_frame(rx_frame),
    .rx_counts(rx_counts),
    .phy_valid(phy_valid),
    .phy_framing_err(phy_framing_err),
    .phy_glitch(phy_glitch),
    .phy_start(phy_start),
    .phy_busy(phy_busy)
);

bind ysl_top ysl_reset_sva u_reset_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .rst_n_reg        (rst_n_reg),
    .tx_lane_clk      (tx_lane_clk),
    .tx_lane_rst_n    (tx_lane_rst_n),
    .tx_lane_rst_n_reg(tx_lane_rst_n_reg),
    .rx_lane_clk      (rx_lane_clk),
    .rx_lane_rst_n    (rx_lane_rst_n),
    .rx_lane_rst_n_reg(rx_lane_rst_n_reg),
    .link_reset       (link_reset),
    .s_axis_tready    (s_axis_tready),
    .m_axis_tvalid    (m_axis_tvalid),
    .s_bc_tready      (s_bc_tready),
    .m_bc_tvalid      (m_bc_tvalid),
    .s_apb_pready     (s_apb_pready),
    .irq              (irq),
    .phy_powerdown    (phy_powerdown),
    .phy_tx_data      (phy_tx_data),
    .phy_tx_k         (phy_tx_k),
    .ln_tx_valid      (ln_tx_valid),
    .rx_beat_valid    (rx_beat_valid),
    .rxw_valid        (rxw_valid),
    .rxb_valid        (rxb_valid),
    .fct_rx_valid     (fct_rx_valid)
);

bind ysl_reset_copy ysl_reset_copy_sva #(
    .COPIES(COPIES)
) u_reset_copy_sva (
    .clk(clk),
    .d  (d),
    .q  (q)
);

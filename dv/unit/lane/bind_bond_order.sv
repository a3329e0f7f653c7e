bind ysl_bond ysl_bond_order_sva #(
    .KEY_W(24)
) u_bond_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_reset   (u_rx.link_copy[0]),
    .lane_active  (lane_active_reg),
    .rx_set       (rx_set),
    .rx_beat_valid(rx_beat_valid),
    .rx_beat_data (rx_beat_data),
    .rx_beat_k    (rx_beat_k),
    .rx_break     (rx_break),
    .mark_error   (mark_error),
    .marker_damage(tb_bond.marker_damage_on)
);

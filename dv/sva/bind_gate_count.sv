bind ysl_clock_gate ysl_gate_count #(
    .FLOPS(FLOPS)
) u_gate_count (
    .clk (clk),
    .gclk(gclk)
);

bind ysl_top ysl_gate_window u_gate_window (
    .clk        (clk),
    .tx_lane_clk(tx_lane_clk),
    .rx_lane_clk(rx_lane_clk)
);

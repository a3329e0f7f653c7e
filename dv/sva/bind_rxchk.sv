bind ysl_rxchk ysl_rxchk_sva u_rxchk_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_reset   (link_reset),
    .rxw_valid    (rxw_valid),
    .rxw_chan     (rxw_chan),
    .rxb_valid    (rxb_valid),
    .fct_rx_valid (fct_rx_valid),
    .fct_rx_chan  (fct_rx_chan),
    .fb_valid     (fb_valid),
    .ack_due      (ack_due),
    .nack_due     (nack_due),
    .nack_pol     (nack_pol),
    .nack_seq     (nack_seq),
    .nack_sent    (nack_sent),
    .lctl_rx_valid(lctl_rx_valid),
    .lctl_rx_type (lctl_rx_type)
);

bind ysl_rxchk_hold ysl_rxchk_hold_sva u_hold_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_reset  (link_reset),
    .un_wr_count (un_wr_count),
    .un_wr_base  (un_wr_base),
    .hold_rd_ptr (hold_rd_ptr),
    .un_desc_push(un_desc_push),
    .desc_rd_idx (desc_rd_idx),
    .jd_push     (jd_push)
);

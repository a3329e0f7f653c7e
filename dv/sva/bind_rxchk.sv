bind ysl_rxchk ysl_rxchk_sva u_rxchk_sva (
    .clk(clk),
    .rst_n(rst_n),
    .link_reset(link_reset),
    .rxw_valid(rxw_valid),
    .rxw_chan(rxw_chan),
    .rxb_valid(rxb_valid),
    .fct_rx_valid(fct_rx_valid),
    .fct_rx_chan(fct_rx_chan),
    .fb_valid(fb_valid),
    .ack_due(ack_due),
    .nack_due(nack_due),
    .nack_pol(nack_pol),
    .nack_seq(nack_seq),
    .nack_sent(nack_sent),
    .ack_sent(ack_sent),
    .lctl_rx_valid(lctl_rx_valid),
    .lctl_rx_type(lctl_rx_type),
    .rst_n_copies({
      u_demux.rst_n_copy,
      u_unfrm.rst_n_copy,
      u_assemble.rst_n_copy,
      u_anls.rst_n_copy,
      u_judge.rst_n_copy,
      u_hold.rst_n_copy
    }),
    .link_reset_copies({
      u_demux.link_reset_copy,
      u_unfrm.link_reset_copy,
      u_assemble.link_reset_copy,
      u_anls.link_reset_copy,
      u_judge.link_reset_copy,
      u_hold.link_reset_copy
    }),
    .order_copies(u_assemble.un_ctrl_first)
);

bind ysl_rxchk_hold ysl_rxchk_hold_sva u_hold_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_reset  (reset_copy[0]),
    .un_wr_count (un_wr_count),
    .un_wr_base  (un_wr_base),
    .hold_rd_ptr (hold_rd_ptr),
    .un_desc_push(un_desc_push),
    .desc_rd_idx (rd_idx_reg),
    .jd_push     (jd_push),
    .x_ready     (x_ready),
    .y_ready     (y_ready),
    .x_copy      (x_copy),
    .y_copy      (y_copy),
    .x_table     ({desc_data[rd_idx_reg[4:0]], accept_reg[rd_idx_reg[4:0]]}),
    .y_table     ({desc_data[next_idx[4:0]], accept_reg[next_idx[4:0]]}),
    .idx_step    (idx_step),
    .rotate_step (rotate_step)
);

bind ysl_rxchk_judge ysl_rxchk_judge_sva u_judge_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_reset      (reset_copy[0]),
    .recovering_reg  (recovering_reg),
    .nack_due        (nack_due),
    .nack_sent       (nack_sent),
    .nack_loaded_reg (nack_loaded_reg),
    .nack_created_reg(nack_created_reg),
    .nack_again      (nack_again),
    .tx_set_change   (tx_set_change),
    .ack_due         (ack_due),
    .ack_reason_reg  (ack_reason_reg)
);

bind ysl_top ysl_cover_top u_cover_top (
    .clk           (clk),
    .rst_n         (rst_n),
    .tx_lane_rst_n (tx_lane_rst_n),
    .rx_lane_rst_n (rx_lane_rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_axis_tvalid (s_axis_tvalid),
    .s_bc_tvalid   (s_bc_tvalid),
    .link_up       (link_up),
    .full_sent     (txfrm_evt[`YSL_EV_FULL_SENT]),
    .full_received (rxchk_evt[`YSL_EV_FULL_RX]),
    .rx_beat_valid (rx_beat_valid),
    .rx_beat_data  (rx_beat_data),
    .rx_beat_k     (rx_beat_k),
    .tx_credit     ({
      u_vcbuf.u_tx.g_chan[7].credit_reg,
      u_vcbuf.u_tx.g_chan[6].credit_reg,
      u_vcbuf.u_tx.g_chan[5].credit_reg,
      u_vcbuf.u_tx.g_chan[4].credit_reg,
      u_vcbuf.u_tx.g_chan[3].credit_reg,
      u_vcbuf.u_tx.g_chan[2].credit_reg,
      u_vcbuf.u_tx.g_chan[1].credit_reg,
      u_vcbuf.u_tx.g_chan[0].credit_reg
    }),
    .tx_waiting    ({
      u_vcbuf.u_tx.g_chan[7].waiting_reg,
      u_vcbuf.u_tx.g_chan[6].waiting_reg,
      u_vcbuf.u_tx.g_chan[5].waiting_reg,
      u_vcbuf.u_tx.g_chan[4].waiting_reg,
      u_vcbuf.u_tx.g_chan[3].waiting_reg,
      u_vcbuf.u_tx.g_chan[2].waiting_reg,
      u_vcbuf.u_tx.g_chan[1].waiting_reg,
      u_vcbuf.u_tx.g_chan[0].waiting_reg
    }),
    .rx_outstanding(u_vcbuf.u_rx.outstanding_all)
);

bind ysl_retry ysl_cover_retry u_cover_retry (
    .clk           (clk),
    .rst_n         (rst_n),
    .fb_valid      (fb_valid),
    .fb_nack       (fb_nack),
    .fb_entry_valid(fb_in_valid_reg),
    .fb_entry_nack (fb_in_nack_reg),
    .take_fb       (take_fb),
    .take_valid    (take_valid),
    .take_nack     (take_nack),
    .take_pol      (take_pol),
    .p_tx          (p_tx_reg),
    .take_timeout  (take_timeout),
    .take_replay   (take_replay),
    .hold_port     (hold_port),
    .pend_ack      (pend_ack_reg),
    .pend_nack     (pend_nack_reg),
    .take_pend     (take_pend_ack || take_pend_nack),
    .free_cmd      (free_cmd_reg),
    .rp_active     (rp_active)
);

bind ysl_bond_ctrl ysl_cover_bond u_cover_bond (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up_reg),
    .op           (op_reg),
    .op_next      (op_next),
    .mark_taken   (mark_taken),
    .fail_switch  (fail_switch_reg),
    .tx_set       (tx_set_reg),
    .target       (target_reg),
    .lane_active  (lane_active),
    .lctl_rx_valid(lctl_rx_valid),
    .lctl_rx_type (lctl_rx_type)
);

bind ysl_lane_ctrl ysl_cover_lane u_cover_lane (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state_reg),
    .init_timeout(init_state && (init_timer_reg == INIT_TIMEOUT))
);

bind ysl_mgmt_link ysl_cover_mgmt u_cover_mgmt (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_reset (link_reset_reg),
    .soft_reset (soft_reset),
    .nack_over  (nack_over),
    .replay_over(replay_over),
    .flow_over  (flow_over),
    .link_lost  (link_lost),
    .fresh_over (fresh_over),
    .esc_enable (esc_enable),
    .flow_error (flow_error)
);

bind ysl_qos ysl_cover_qos u_cover_qos (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .tx_ready    (tx_ready),
    .allowed_next(allowed_next),
    .eligible    (eligible),
    .prio        (prio_reg),
    .credit      ({
      credit_reg[7],
      credit_reg[6],
      credit_reg[5],
      credit_reg[4],
      credit_reg[3],
      credit_reg[2],
      credit_reg[1],
      credit_reg[0]
    }),
    .limit       (limit_reg),
    .grant_next  (grant_next),
    .winner      (winner),
    .grant_take  (grant_take)
);

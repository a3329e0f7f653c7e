bind ysl_qos ysl_qos_sva u_qos_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_reset (link_reset),
    .cfg_sched  (cfg_sched),
    .tx_ready   (tx_ready),
    .grant_valid(grant_valid),
    .grant_chan (grant_chan),
    .grant_take (grant_take),
    .slot_now   (slot_now),
    .clear      (clear),
    .rst_copy_n (rst_copy_n),
    .link_copy  (link_copy),
    .limit      (limit_reg),
    .credit     ({
      credit_reg[7],
      credit_reg[6],
      credit_reg[5],
      credit_reg[4],
      credit_reg[3],
      credit_reg[2],
      credit_reg[1],
      credit_reg[0]
    })
);

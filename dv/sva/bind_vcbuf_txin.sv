bind ysl_vcbuf_txin ysl_vcbuf_txin_sva u_vcbuf_txin_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_rst_n     (port_rst_n),
    .s_tdata        (s_tdata),
    .s_tkeep        (s_tkeep),
    .s_tlast        (s_tlast),
    .s_tuser        (s_tuser),
    .s_tvalid       (s_tvalid),
    .s_tready       (s_tready),
    .in_data_reg    (in_data_reg),
    .in_keep_reg    (in_keep_reg),
    .in_last_reg    (in_last_reg),
    .in_user_reg    (in_user_reg),
    .accept         (accept),
    .accept_words   (accept_words),
    .stage_count_reg(stage_count_reg)
);

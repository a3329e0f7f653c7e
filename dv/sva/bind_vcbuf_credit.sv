bind ysl_vcbuf_rx ysl_vcbuf_credit_sva #(
    .BANK_AW(BANK_AW)
) u_credit_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_reset   (link_reset),
    .fct_sent     (fct_sent),
    .fct_sent_chan(fct_sent_chan),
    .rxw_valid    (rxw_valid),
    .rxw_chan     (rxw_chan),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tkeep (m_axis_tkeep),
    .wa_en        (wa_en_reg),
    .wa_addr      (wa_addr_reg),
    .rb_en        (rb_en_reg),
    .rb_we        (rb_we_reg),
    .rb_addr      (rb_addr_reg)
);

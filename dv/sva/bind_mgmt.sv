bind ysl_mgmt ysl_mgmt_sva u_mgmt_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .link_reset   (link_reset),
    .link_fresh   (link_fresh),
    .cause        (u_link.cause)
);

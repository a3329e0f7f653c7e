bind ysl_async_fifo ysl_async_fifo_sva #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_async_fifo_sva (
    .wr_clk     (wr_clk),
    .wr_rst_n   (wr_rst_n),
    .wr_ready   (wr_ready),
    .wr_push    (wr_push),
    .wr_link_reg(wr_link_reg),
    .wr_bin_reg (wr_bin_reg),
    .wr_gray_reg(wr_gray_reg),
    .rd_clk     (rd_clk),
    .rd_rst_n   (rd_rst_n),
    .rd_valid   (rd_valid),
    .rd_pop     (rd_pop),
    .rd_link_reg(rd_link_reg),
    .rd_bin_reg (rd_bin_reg),
    .rd_gray_reg(rd_gray_reg),
    .rd_data    (rd_data)
);

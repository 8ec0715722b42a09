// Checker binds for shared primitives

bind ptr_fifo ptr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LEVEL_WIDTH(LEVEL_WIDTH)
) u_ptr_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind ptr_skid ptr_skid_checker #(
    .WIDTH(WIDTH)
) u_ptr_skid_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

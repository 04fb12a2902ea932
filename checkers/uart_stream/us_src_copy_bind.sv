// Binds the source-copy checker to the uart_stream top: its two APB ports and BUSY.
bind uart_stream us_src_copy_chk u_us_src_copy_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .busy         (busy),
    .m_apb_psel   (m_apb_psel),
    .m_apb_penable(m_apb_penable),
    .m_apb_pwrite (m_apb_pwrite),
    .m_apb_paddr  (m_apb_paddr),
    .m_apb_pprot  (m_apb_pprot),
    .m_apb_pready (m_apb_pready)
);

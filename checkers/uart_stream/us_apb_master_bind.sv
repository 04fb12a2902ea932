// Binds the APB master rule checker to every us_apb_master instance.
bind us_apb_master us_apb_master_chk u_us_apb_master_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (m_apb_psel),
    .penable     (m_apb_penable),
    .pwrite      (m_apb_pwrite),
    .paddr       (m_apb_paddr),
    .pwdata      (m_apb_pwdata),
    .pstrb       (m_apb_pstrb),
    .pprot       (m_apb_pprot),
    .pready      (m_apb_pready),
    .pslverr     (m_apb_pslverr),
    .timeout     (timeout_reg),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .busy        (busy),
    .done        (done),
    .done_error  (done_error),
    .done_timeout(done_timeout)
);

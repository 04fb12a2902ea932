// Binds the APB4 protocol checker to the companion blocks' shared APB front end. A block
// whose fetches wait longer than three clocks binds its own instance instead.
bind apb_reg_if apb_slave_chk #(
    .WAIT_MAX(3)
) u_apb_slave_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);

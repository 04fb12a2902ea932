// Binds the top-level checker to quad_enc.
bind quad_enc qe_top_chk u_qe_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_apb_pready(s_apb_pready)
);

// Binds the one-byte-on-the-line checker to every us_tx instance.
bind us_tx us_tx_chk u_us_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .tick        (tick),
    .fifo_pop    (fifo_pop),
    .fifo_empty  (fifo_empty),
    .active      (active_reg),
    .line        (line_reg),
    .nbits       (nbits_reg),
    .fifo_data   (fifo_data),
    .cfg_parity  (cfg_parity),
    .cfg_stop2   (cfg_stop2),
    .cfg_loopback(cfg_loopback),
    .txd         (txd_reg)
);

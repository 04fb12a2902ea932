// Binds the receiver rule model to every us_rx instance.
bind us_rx us_rx_model_chk u_us_rx_model_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .tick      (tick),
    .line      (line),
    .cfg_parity(cfg_parity),
    .rx_valid  (rx_valid),
    .rx_data   (rx_data),
    .rx_fe     (rx_fe),
    .rx_pe     (rx_pe),
    .rx_be     (rx_be),
    .rx_idle   (rx_idle)
);

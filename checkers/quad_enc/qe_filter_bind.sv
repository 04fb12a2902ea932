// Binds the filter checker to every qe_filter instance.
bind qe_filter qe_filter_chk u_qe_filter_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sample_tick(sample_tick),
    .filter_len (filter_len),
    .sync_in    (sync_in),
    .level      (level_reg),
    .count      (count_reg)
);

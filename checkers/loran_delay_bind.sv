// Binds the cross-unit checker to the loran_delay top level, on the wires between its units.
bind loran_delay loran_delay_chk #(
    .SAMPLE_DIV(SAMPLE_DIV)
) u_loran_delay_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_valid(sample_valid),
    .sample_x0   (sample_x0),
    .sample_x1   (sample_x1),
    .sample_err  (sample_err),
    .tag_valid   (tag_valid),
    .tag_x0      (tag_x0),
    .tag_x1      (tag_x1),
    .tag_err     (tag_err),
    .tag_trig    (tag_trig),
    .meas_state  (meas_state),
    .meas_arm    (meas_arm),
    .meas_abort  (meas_abort),
    .soft_reset  (soft_reset),
    .corr_busy   (corr_busy),
    .win_done    (win_done),
    .capturing   (capturing),
    .rec_done    (rec_done),
    .rec_valid   (rec_valid),
    .pk_done     (pk_done),
    .result_valid(result_valid)
);

// Binds the result checker to every peak instance.
bind peak peak_chk #(
    .MAX_LAG(MAX_LAG)
) u_peak_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_reset   (soft_reset),
    .abort        (abort),
    .s_pk_valid   (s_pk_valid),
    .s_pk_index   (s_pk_index),
    .s_pk_value   (s_pk_value),
    .s_pk_first   (s_pk_first),
    .s_pk_last    (s_pk_last),
    .done         (done),
    .result_lag   (result_lag),
    .result_value (result_value),
    .result_prev  (result_prev),
    .result_next  (result_next),
    .result_oor   (result_oor),
    .compare_valid(in_valid_reg),
    .value_equal  (value_equal),
    .closer       (closer)
);

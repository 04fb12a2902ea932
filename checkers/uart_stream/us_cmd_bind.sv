// Binds the host command parser checker to every us_cmd instance.
bind us_cmd us_cmd_chk u_us_cmd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .count_clear(count_clear),
    .cfg_cmd_en (cfg_cmd_en),
    .cfg_gap    (cfg_gap),
    .tick       (tick),
    .rx_idle    (rx_idle),
    .rx_valid   (rx_valid),
    .rx_data    (rx_data),
    .rx_error   (rx_error),
    .cmd_valid  (cmd_valid),
    .cmd_opcode (cmd_opcode),
    .cmd_arg    (cmd_arg),
    .cmd_good   (cmd_good),
    .cmd_bad    (cmd_bad),
    .count_good (count_good),
    .count_bad  (count_bad)
);

// Binds the axis checker to every qe_axis instance.
bind qe_axis qe_axis_chk u_qe_axis_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sample_tick(sample_tick),
    .ax_ctrl    (ax_ctrl),
    .cpr_top    (cpr_top),
    .preset     (preset),
    .cmp0       (cmp0),
    .cmp1       (cmp1),
    .cmd_clear  (cmd_clear),
    .cmd_load   (cmd_load),
    .idx_seen   (idx_seen),
    .filt_a     (filt_a),
    .filt_b     (filt_b),
    .step       (step),
    .step_up    (step_up),
    .illegal    (illegal),
    .ev_index   (ev_index),
    .pos        (pos),
    .match0     (match0),
    .match1     (match1),
    .cmp_out    (cmp_out)
);

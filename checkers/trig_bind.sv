// Binds the trigger checker to every trig instance, with the unit's channel count.
bind trig trig_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_trig_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .soft_reset (soft_reset),
    .arm        (arm),
    .cfg_ch_en  (cfg_ch_en),
    .trig_enable(trig_enable),
    .sw_trig_req(sw_trig_req),
    .s_valid    (s_valid),
    .s_x0       (s_x0),
    .s_x1       (s_x1),
    .s_err      (s_err),
    .m_valid    (m_valid),
    .m_x0       (m_x0),
    .m_x1       (m_x1),
    .m_err      (m_err),
    .m_trig     (m_trig),
    .m_first    (m_first),
    .trig_out   (trig_out),
    .base0      (base0),
    .base1      (base1),
    .active     (active)
);

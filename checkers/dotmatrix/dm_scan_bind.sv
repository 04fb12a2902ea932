// Binds the display-pin checker to every dm_scan instance.
bind dm_scan dm_scan_chk #(
    .COLS(COLS)
) u_dm_scan_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_blank   (cfg_blank),
    .shift_active(shift_active_reg),
    .dead_frame  (dead_reg),
    .latch_c     (latch_c),
    .sclk_c      (sclk_c),
    .oe_on_c     (oe_on_c),
    .row_on_c    (row_on_c),
    .row         (row_reg),
    .m_col_sdata (m_col_sdata),
    .m_col_sclk  (m_col_sclk),
    .m_col_latch (m_col_latch),
    .m_col_oe_n  (m_col_oe_n),
    .m_row       (m_row)
);

// Binds the formatter checker to every dm_fmt instance.
bind dm_fmt dm_fmt_chk u_dm_fmt_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .txt_pend(txt_pend),
    .fmt_go  (fmt_go),
    .fmt_busy(fmt_busy),
    .wr_en   (wr_en),
    .wr_pos  (wr_pos),
    .done    (done)
);

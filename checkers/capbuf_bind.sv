// Binds the capture-record checker to every capbuf instance, with its RAM-side internals.
bind capbuf capbuf_chk u_capbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .soft_reset (soft_reset),
    .arm        (arm),
    .abort      (abort),
    .cfg_pretrig(cfg_pretrig),
    .s_valid    (s_valid),
    .s_trig     (s_trig),
    .capturing  (capturing),
    .rec_done   (rec_done),
    .rec_valid  (rec_valid),
    .rd_req     (rd_req),
    .rd_index   (rd_index),
    .rd_valid   (rd_valid),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .rd_access  (rd_access),
    .rd_addr    (rd_addr_reg)
);

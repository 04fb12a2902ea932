// Binds the capture-record checker to every capbuf instance, with its write-side internals.
bind capbuf capbuf_chk u_capbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .soft_reset(soft_reset),
    .arm       (arm),
    .abort     (abort),
    .capturing (capturing),
    .rec_done  (rec_done),
    .rec_valid (rec_valid),
    .rd_req    (rd_req),
    .rd_valid  (rd_valid),
    .wr_en     (wr_en),
    .wr_trig   (wr_trig),
    .wr_addr   (wr_addr),
    .triggered (triggered_reg),
    .start     (start_reg),
    .pretrig   (pretrig_reg),
    .rd_access (rd_access)
);

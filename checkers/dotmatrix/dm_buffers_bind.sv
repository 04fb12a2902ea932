// Binds the double-buffer checker to every dm_textbuf and dm_pixbuf instance.
bind dm_textbuf dm_buffers_chk u_dm_textbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_wr_en  (apb_wr_en),
    .other_wr_en(fmt_wr_en),
    .len_wr_en  (apb_len_wr_en),
    .pend       (pend_reg),
    .front      (front_reg),
    .frame_bnd  (frame_bnd)
);

bind dm_pixbuf dm_buffers_chk u_dm_pixbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_wr_en  (apb_wr_en),
    .other_wr_en(1'b0),
    .len_wr_en  (1'b0),
    .pend       (pend_reg),
    .front      (front_reg),
    .frame_bnd  (frame_bnd)
);

// Binds the scroll checker to every dm_scroll instance.
bind dm_scroll dm_scroll_chk u_dm_scroll_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_bnd  (frame_bnd),
    .scrolling  (scrolling),
    .front_len  (front_len),
    .offset_char(char_reg),
    .offset_col (col_reg)
);

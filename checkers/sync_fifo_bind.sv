// Binds the FIFO invariant checker to every sync_fifo instance.
bind sync_fifo sync_fifo_chk #(
    .DEPTH(DEPTH)
) u_sync_fifo_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .clear (clear),
    .push  (push),
    .pop   (pop),
    .empty (empty),
    .full  (full),
    .level (level),
    .wr_ptr(wr_ptr_reg),
    .rd_ptr(rd_ptr_reg)
);

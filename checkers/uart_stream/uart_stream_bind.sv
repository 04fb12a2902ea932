// Binds the cross-unit checker to the uart_stream top.
bind uart_stream uart_stream_chk u_uart_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pack_push  (pack_push),
    .apb_tx_push(apb_tx_push),
    .tx_full    (tx_full),
    .pair_push  (pair_push),
    .pair_pop   (pair_pop),
    .pair_full  (pair_full),
    .m_apb_psel (m_apb_psel),
    .busy       (busy),
    .irq_status (u_regs.irq_status_reg),
    .irq_enable (u_regs.irq_enable_reg),
    .irq        (irq),
    .pkt_done   (pkt_done),
    .cut        (u_pack.pad_reg)
);

# uart_stream RTL, simulation and synthesis (shared pieces by their rtl/ path)
rtl/sync_2ff.v
rtl/apb_reg_if.v
rtl/sync_fifo.v
rtl/uart_stream/us_baud.v
rtl/uart_stream/us_tx.v
rtl/uart_stream/us_rx.v
rtl/uart_stream/us_cmd.v
rtl/uart_stream/us_crc16.v
rtl/uart_stream/us_apb_master.v
rtl/uart_stream/us_fetch.v
rtl/uart_stream/us_pack.v
rtl/uart_stream/us_regs.v
rtl/uart_stream/uart_stream.v

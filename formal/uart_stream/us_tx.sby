# us_tx: one character on the line at a time, 16 ticks a bit, the frame as latched at the pop.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/uart_stream rtl/uart_stream/us_tx.v formal/uart_stream/us_tx_formal.sv --top us_tx_formal
prep -top us_tx_formal

[files]
rtl/uart_stream/uart_stream_defs.vh rtl/uart_stream/uart_stream_defs.vh
rtl/uart_stream/us_tx.v rtl/uart_stream/us_tx.v
formal/uart_stream/us_tx_formal.sv formal/uart_stream/us_tx_formal.sv

# us_rx: the receiver against a model of its rules (start, majority sampling, false start,
# parity, framing, break, wait for high), entry by entry and clock by clock.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/uart_stream rtl/uart_stream/us_rx.v formal/uart_stream/us_rx_formal.sv --top us_rx_formal
prep -top us_rx_formal

[files]
rtl/uart_stream/uart_stream_defs.vh rtl/uart_stream/uart_stream_defs.vh
rtl/uart_stream/us_rx.v rtl/uart_stream/us_rx.v
formal/uart_stream/us_rx_formal.sv formal/uart_stream/us_rx_formal.sv

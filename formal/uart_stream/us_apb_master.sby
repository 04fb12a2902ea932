# us_apb_master: APB4 master handshake of the uart_stream source port (setup then access,
# held controls, exact PREADY timeout, strobes, one completion per request).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang rtl/uart_stream/us_apb_master.v formal/uart_stream/us_apb_master_formal.sv --top us_apb_master_formal
prep -top us_apb_master_formal

[files]
rtl/uart_stream/us_apb_master.v rtl/uart_stream/us_apb_master.v
formal/uart_stream/us_apb_master_formal.sv formal/uart_stream/us_apb_master_formal.sv

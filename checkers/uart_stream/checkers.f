# uart_stream bound checkers (shared ones by path)
checkers/apb_slave_chk.sv
checkers/apb_reg_if_bind.sv
checkers/sync_fifo_chk.sv
checkers/sync_fifo_bind.sv
checkers/uart_stream/us_apb_master_chk.sv
checkers/uart_stream/us_apb_master_bind.sv
checkers/uart_stream/us_tx_chk.sv
checkers/uart_stream/us_tx_bind.sv
checkers/uart_stream/us_rx_chk.sv
checkers/uart_stream/us_rx_bind.sv
checkers/uart_stream/us_rx_model_chk.sv
checkers/uart_stream/us_rx_model_bind.sv
checkers/uart_stream/uart_stream_chk.sv
checkers/uart_stream/uart_stream_bind.sv
checkers/uart_stream/us_src_copy_chk.sv
checkers/uart_stream/us_src_copy_bind.sv
checkers/uart_stream/us_cmd_chk.sv
checkers/uart_stream/us_cmd_bind.sv

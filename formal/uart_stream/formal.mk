# uart_stream proofs (included by formal/formal.mk)
FORMAL_PROOFS += us_apb_master
us_apb_master.sby := formal/uart_stream/us_apb_master.sby
FORMAL_PROOFS += us_tx
us_tx.sby := formal/uart_stream/us_tx.sby
FORMAL_PROOFS += us_rx
us_rx.sby := formal/uart_stream/us_rx.sby

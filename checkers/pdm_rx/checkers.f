# pdm_rx checkers and their binds; shared checkers by their checkers/ path
checkers/apb_slave_chk.sv
checkers/apb_reg_if_bind.sv
checkers/sync_fifo_chk.sv
checkers/sync_fifo_bind.sv
checkers/pdm_rx/pdm_rx_chk.sv
checkers/pdm_rx/pdm_rx_timing_chk.sv
checkers/pdm_rx/pdm_rx_comb_chk.sv
checkers/pdm_rx/pdm_rx_fir_chk.sv
checkers/pdm_rx/pdm_rx_post_chk.sv
checkers/pdm_rx/pdm_rx_bind.sv

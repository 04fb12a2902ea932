# pdm_rx RTL file list (paths from the tree's top); shared pieces by their rtl/ path
rtl/sync_2ff.v
rtl/apb_reg_if.v
rtl/sync_fifo.v
rtl/pdm_rx/pdm_rx_regs.v
rtl/pdm_rx/pdm_rx_timing.v
rtl/pdm_rx/pdm_rx_cic_int.v
rtl/pdm_rx/pdm_rx_comb.v
rtl/pdm_rx/pdm_rx_seq.v
rtl/pdm_rx/pdm_rx_coef.v
rtl/pdm_rx/pdm_rx_fir.v
rtl/pdm_rx/pdm_rx_post.v
rtl/pdm_rx/pdm_rx.v

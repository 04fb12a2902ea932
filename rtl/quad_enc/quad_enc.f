# quad_enc RTL, simulation and synthesis (shared pieces by their rtl/ path)
rtl/sync_2ff.v
rtl/apb_reg_if.v
rtl/quad_enc/qe_filter.v
rtl/quad_enc/qe_decode.v
rtl/quad_enc/qe_position.v
rtl/quad_enc/qe_compare.v
rtl/quad_enc/qe_rate.v
rtl/quad_enc/qe_axis.v
rtl/quad_enc/qe_timebase.v
rtl/quad_enc/qe_regs.v
rtl/quad_enc/quad_enc.v

# qe_apb: the quad_enc APB slave (two axes): no wait state, PSLVERR exactly on the refusal
# rules and only in an access phase, PRDATA 0 on writes and errors.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -Irtl -Irtl/quad_enc rtl/sync_2ff.v rtl/apb_reg_if.v rtl/quad_enc/qe_filter.v rtl/quad_enc/qe_decode.v rtl/quad_enc/qe_position.v rtl/quad_enc/qe_compare.v rtl/quad_enc/qe_rate.v rtl/quad_enc/qe_axis.v rtl/quad_enc/qe_timebase.v rtl/quad_enc/qe_regs.v rtl/quad_enc/quad_enc.v formal/quad_enc/qe_apb_formal.sv --top qe_apb_formal
prep -top qe_apb_formal

[files]
rtl/quad_enc/quad_enc_defs.vh rtl/quad_enc/quad_enc_defs.vh
rtl/sync_2ff.v rtl/sync_2ff.v
rtl/apb_reg_if.v rtl/apb_reg_if.v
rtl/quad_enc/qe_filter.v rtl/quad_enc/qe_filter.v
rtl/quad_enc/qe_decode.v rtl/quad_enc/qe_decode.v
rtl/quad_enc/qe_position.v rtl/quad_enc/qe_position.v
rtl/quad_enc/qe_compare.v rtl/quad_enc/qe_compare.v
rtl/quad_enc/qe_rate.v rtl/quad_enc/qe_rate.v
rtl/quad_enc/qe_axis.v rtl/quad_enc/qe_axis.v
rtl/quad_enc/qe_timebase.v rtl/quad_enc/qe_timebase.v
rtl/quad_enc/qe_regs.v rtl/quad_enc/qe_regs.v
rtl/quad_enc/quad_enc.v rtl/quad_enc/quad_enc.v
formal/quad_enc/qe_apb_formal.sv formal/quad_enc/qe_apb_formal.sv

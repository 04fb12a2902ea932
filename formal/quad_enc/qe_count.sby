# qe_count: the position moves by at most one count per filtered sample and never on an
# illegal transition, except by a command or an index reset; OVF and UNF exactly with a
# wrapping step (one qe_axis, inputs free).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl -Irtl/quad_enc rtl/sync_2ff.v rtl/quad_enc/qe_filter.v rtl/quad_enc/qe_decode.v rtl/quad_enc/qe_position.v rtl/quad_enc/qe_compare.v rtl/quad_enc/qe_rate.v rtl/quad_enc/qe_axis.v formal/quad_enc/qe_count_formal.sv --top qe_count_formal
prep -top qe_count_formal

[files]
rtl/quad_enc/quad_enc_defs.vh rtl/quad_enc/quad_enc_defs.vh
rtl/sync_2ff.v rtl/sync_2ff.v
rtl/quad_enc/qe_filter.v rtl/quad_enc/qe_filter.v
rtl/quad_enc/qe_decode.v rtl/quad_enc/qe_decode.v
rtl/quad_enc/qe_position.v rtl/quad_enc/qe_position.v
rtl/quad_enc/qe_compare.v rtl/quad_enc/qe_compare.v
rtl/quad_enc/qe_rate.v rtl/quad_enc/qe_rate.v
rtl/quad_enc/qe_axis.v rtl/quad_enc/qe_axis.v
formal/quad_enc/qe_count_formal.sv formal/quad_enc/qe_count_formal.sv

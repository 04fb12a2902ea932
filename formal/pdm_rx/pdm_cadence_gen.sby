# pdm_cadence_gen: pdm_rx timing unit and frame sequencer for every legal DIV, R and D:
# PDM clock from the phase counter, requests served at period boundaries, phase modulo DIV,
# period index modulo R, frame edges at their place, the set exactly LAT after a computing
# frame edge. The fixed-setting proofs add the R x DIV x D spacing itself.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/pdm_rx rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_seq.v formal/pdm_rx/pdm_cadence_gen_formal.sv --top pdm_cadence_gen_formal
prep -top pdm_cadence_gen_formal

[files]
rtl/pdm_rx/pdm_rx_defs.vh rtl/pdm_rx/pdm_rx_defs.vh
rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_timing.v
rtl/pdm_rx/pdm_rx_seq.v rtl/pdm_rx/pdm_rx_seq.v
formal/pdm_rx/pdm_cadence_gen_formal.sv formal/pdm_rx/pdm_cadence_gen_formal.sv

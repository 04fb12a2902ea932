# pdm_cadence_k48: pdm_rx output cadence and PDM clock (timing unit and frame sequencer) at
# the 48 kHz-class setting (DIV 12, R 43), with D, capture phases, channel enables and
# restart or stop requests free.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/pdm_rx rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_seq.v formal/pdm_rx/pdm_cadence_formal.sv --top pdm_cadence_formal -G P_DIV=12 -G P_R=43
prep -top pdm_cadence_formal

[files]
rtl/pdm_rx/pdm_rx_defs.vh rtl/pdm_rx/pdm_rx_defs.vh
rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_timing.v
rtl/pdm_rx/pdm_rx_seq.v rtl/pdm_rx/pdm_rx_seq.v
formal/pdm_rx/pdm_cadence_formal.sv formal/pdm_rx/pdm_cadence_formal.sv

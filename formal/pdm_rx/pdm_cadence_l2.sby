# pdm_cadence_l2: pdm_rx output cadence and PDM clock (timing unit and frame sequencer) with
# two lines (four channels, LAT 238) at DIV 16, R 32 (the 48.828 kHz setting), with D,
# capture phases, channel enables and restart or stop requests free.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/pdm_rx rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_seq.v formal/pdm_rx/pdm_cadence_formal.sv --top pdm_cadence_formal -G P_DIV=16 -G P_R=32 -G P_NCH=4
prep -top pdm_cadence_formal

[files]
rtl/pdm_rx/pdm_rx_defs.vh rtl/pdm_rx/pdm_rx_defs.vh
rtl/pdm_rx/pdm_rx_timing.v rtl/pdm_rx/pdm_rx_timing.v
rtl/pdm_rx/pdm_rx_seq.v rtl/pdm_rx/pdm_rx_seq.v
formal/pdm_rx/pdm_cadence_formal.sv formal/pdm_rx/pdm_cadence_formal.sv

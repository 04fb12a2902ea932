# adc_if: start period and width, sclk, strobe phase, frame length and contents, at the
# default SAMPLE_DIV = 1136 and LEAD_BITS = 4.
[options]
mode prove
depth 50

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/sync_2ff.v rtl/adc_if.v formal/adc_if_formal.sv --top adc_if_formal
prep -top adc_if_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/sync_2ff.v rtl/sync_2ff.v
rtl/adc_if.v rtl/adc_if.v
formal/adc_if_formal.sv formal/adc_if_formal.sv

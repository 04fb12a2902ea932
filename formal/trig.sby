# trig: at most one trigger per arm, none without trig_enable on the sample's entry clock.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/trig.v formal/trig_formal.sv --top trig_formal
prep -top trig_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/trig.v rtl/trig.v
formal/trig_formal.sv formal/trig_formal.sv

# ld4_interp_div: the shared divider finishes exactly 17 clocks after each load, three loads
# a run; done exactly 68 clocks after an uncut load and never without one; no publish after
# an abort or soft reset in the run. Full data widths; every input free.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl/loran_delay4 rtl/loran_delay4/ld4_interp.v formal/loran_delay4/ld4_interp_div_formal.sv --top ld4_interp_div_formal
prep -top ld4_interp_div_formal

[files]
rtl/loran_delay4/loran_delay4_defs.vh rtl/loran_delay4/loran_delay4_defs.vh
rtl/loran_delay4/ld4_interp.v rtl/loran_delay4/ld4_interp.v
formal/loran_delay4/ld4_interp_div_formal.sv formal/loran_delay4/ld4_interp_div_formal.sv

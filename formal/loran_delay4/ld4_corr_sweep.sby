# ld4_corr_sweep: corr at three pairs, every lag word written back exactly once per sample of a
# window, in order, on consecutive clocks (loran_delay's corr harness at NUM_PAIRS = 3); both
# macros of a bank on the same controls; one access per bank a clock. The SRAM macros are
# blackboxes cut into free outputs, so the proof is about control only.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl -Irtl/loran_delay4 flow/sram_macros_bb.v rtl/sram_1p_512x32.v rtl/sram_1p_256x32.v rtl/sram_1p_256x48.v rtl/corr.v formal/corr_formal.sv formal/loran_delay4/ld4_corr_sweep_formal.sv --top ld4_corr_sweep_formal
cutpoint -blackbox
prep -top ld4_corr_sweep_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/loran_delay4/loran_delay4_defs.vh rtl/loran_delay4/loran_delay4_defs.vh
flow/sram_macros_bb.v flow/sram_macros_bb.v
rtl/sram_1p_512x32.v rtl/sram_1p_512x32.v
rtl/sram_1p_256x32.v rtl/sram_1p_256x32.v
rtl/sram_1p_256x48.v rtl/sram_1p_256x48.v
rtl/corr.v rtl/corr.v
formal/corr_formal.sv formal/corr_formal.sv
formal/loran_delay4/ld4_corr_sweep_formal.sv formal/loran_delay4/ld4_corr_sweep_formal.sv

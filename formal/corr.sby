# corr: every lag written back exactly once per sample of a window, in order, on consecutive
# clocks; one access per accumulator bank a clock. SRAM macros are formal stubs.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/sram_1p_512x16.v rtl/sram_1p_256x32.v rtl/corr.v formal/stubs/RM_IHPSG13_1P_512x16_c2_bm_bist.sv formal/stubs/RM_IHPSG13_1P_256x32_c2_bm_bist.sv formal/corr_formal.sv --top corr_formal
prep -top corr_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/sram_1p_512x16.v rtl/sram_1p_512x16.v
rtl/sram_1p_256x32.v rtl/sram_1p_256x32.v
rtl/corr.v rtl/corr.v
formal/stubs/RM_IHPSG13_1P_512x16_c2_bm_bist.sv formal/stubs/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
formal/stubs/RM_IHPSG13_1P_256x32_c2_bm_bist.sv formal/stubs/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
formal/corr_formal.sv formal/corr_formal.sv

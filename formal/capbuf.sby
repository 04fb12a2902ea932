# capbuf: no write-pointer overrun, exactly 2048 - PRETRIG post-trigger writes, record start
# and readback addressing.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/sram_1p_1024x16.v rtl/sram_1p_1024xw.v rtl/capbuf.v formal/stubs/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv formal/capbuf_formal.sv --top capbuf_formal
prep -top capbuf_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/sram_1p_1024x16.v rtl/sram_1p_1024x16.v
rtl/sram_1p_1024xw.v rtl/sram_1p_1024xw.v
rtl/capbuf.v rtl/capbuf.v
formal/stubs/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv formal/stubs/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
formal/capbuf_formal.sv formal/capbuf_formal.sv

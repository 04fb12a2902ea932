# loran_delay RTL, simulation and synthesis (the SRAM macros come from the kit, or from
# tests/models in simulation)
rtl/sync_2ff.v
rtl/sram_1p_512x16.v
rtl/sram_1p_256x32.v
rtl/sram_1p_1024x16.v
rtl/sram_1p_1024xw.v
rtl/adc_if.v
rtl/trig.v
rtl/capbuf.v
rtl/corr.v
rtl/peak.v
rtl/meas_ctrl.v
rtl/apb_regs.v
rtl/loran_delay.v

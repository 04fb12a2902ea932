# loran_delay4 RTL, simulation and synthesis (shared and reused units by their rtl/ path;
# the SRAM macros come from the kit, or from tests/models in simulation)
rtl/sync_2ff.v
rtl/apb_reg_if.v
rtl/sram_1p_512x32.v
rtl/sram_1p_256x32.v
rtl/sram_1p_256x48.v
rtl/sram_1p_1024x32.v
rtl/sram_1p_1024xw.v
rtl/adc_if.v
rtl/trig.v
rtl/capbuf.v
rtl/corr.v
rtl/peak.v
rtl/meas_ctrl.v
rtl/loran_delay4/ld4_interp.v
rtl/loran_delay4/ld4_regs.v
rtl/loran_delay4/loran_delay4.v

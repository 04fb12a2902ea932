# loran_delay4 bound checkers: the shared APB checker and its bind, the units' checkers and
# binds by their checkers/ path (they bind by module name with the unit's parameters)
checkers/apb_slave_chk.sv
checkers/apb_reg_if_bind.sv
checkers/adc_if_chk.sv
checkers/adc_if_bind.sv
checkers/trig_chk.sv
checkers/trig_bind.sv
checkers/capbuf_chk.sv
checkers/capbuf_bind.sv
checkers/corr_chk.sv
checkers/corr_bind.sv
checkers/peak_chk.sv
checkers/peak_bind.sv
checkers/meas_ctrl_chk.sv
checkers/meas_ctrl_bind.sv
checkers/loran_delay4/ld4_interp_chk.sv
checkers/loran_delay4/ld4_interp_bind.sv
checkers/loran_delay4/ld4_regs_chk.sv
checkers/loran_delay4/ld4_regs_bind.sv
checkers/loran_delay4/loran_delay4_chk.sv
checkers/loran_delay4/loran_delay4_bind.sv

# bound SystemVerilog checkers: each unit's checker module and its bind statement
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
checkers/apb_slave_chk.sv
checkers/apb_regs_bind.sv
checkers/apb_regs_rules_chk.sv
checkers/apb_regs_rules_bind.sv
checkers/loran_delay_chk.sv
checkers/loran_delay_bind.sv

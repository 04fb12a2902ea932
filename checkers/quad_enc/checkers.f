# quad_enc bound checkers (shared APB checker and its bind by their checkers/ path)
checkers/apb_slave_chk.sv
checkers/apb_reg_if_bind.sv
checkers/quad_enc/qe_filter_chk.sv
checkers/quad_enc/qe_filter_bind.sv
checkers/quad_enc/qe_axis_chk.sv
checkers/quad_enc/qe_axis_bind.sv
checkers/quad_enc/qe_regs_chk.sv
checkers/quad_enc/qe_regs_bind.sv
checkers/quad_enc/qe_top_chk.sv
checkers/quad_enc/qe_top_bind.sv

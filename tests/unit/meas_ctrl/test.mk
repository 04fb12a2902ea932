# meas_ctrl unit test: state table, enable conditions, commands and result rules against a model
TESTS += meas_ctrl_unit
meas_ctrl_unit.top     := tb_meas_ctrl
meas_ctrl_unit.files   := rtl/meas_ctrl.v checkers/meas_ctrl_chk.sv checkers/meas_ctrl_bind.sv \
                          tests/unit/meas_ctrl/tb_meas_ctrl.sv
meas_ctrl_unit.seed    := 301
meas_ctrl_unit.timeout := 180

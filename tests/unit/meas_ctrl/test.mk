# meas_ctrl unit test: state table, enable conditions, commands and result rules against a model
TESTS += meas_ctrl_unit
meas_ctrl_unit.top     := tb_meas_ctrl
meas_ctrl_unit.files   := rtl/meas_ctrl.v checkers/meas_ctrl_chk.sv checkers/meas_ctrl_bind.sv \
                          tests/unit/meas_ctrl/tb_meas_ctrl.sv
meas_ctrl_unit.seed    := 301
meas_ctrl_unit.timeout := 180

# HOLDOFF = 65535: the trigger enabled after exactly 65535 samples, and the samples-since-ARM
# count saturated while the history is not primed; two counts of 26 M clocks at the shortest
# stream spacing (400 clocks), the slowest unit test.
TESTS += meas_ctrl_holdoff
meas_ctrl_holdoff.top     := tb_meas_ctrl
meas_ctrl_holdoff.files   := $(meas_ctrl_unit.files)
meas_ctrl_holdoff.args    := +case=holdoff_max
meas_ctrl_holdoff.seed    := 302
meas_ctrl_holdoff.timeout := 900

# A win_done or a rec_done on the clock of the trigger sample, the other a few clocks later:
# both count from the trigger clock on.
TESTS += meas_ctrl_trig_clock
meas_ctrl_trig_clock.top     := tb_meas_ctrl
meas_ctrl_trig_clock.files   := $(meas_ctrl_unit.files)
meas_ctrl_trig_clock.args    := +case=trigger_clock
meas_ctrl_trig_clock.seed    := 303
meas_ctrl_trig_clock.timeout := 60

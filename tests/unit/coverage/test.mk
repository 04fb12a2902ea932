# Directed top-level test: ABORT completed on each clock around a software trigger's tagged
# sample, then a record that completes before its correlation window, against a model.
TESTS += abort_race
abort_race.top     := tb_abort_race
abort_race.files   := $(RTL_FILES) $(CHECKER_FILES) tests/common/adc_serial_model.sv \
                      tests/unit/coverage/tb_abort_race.sv
abort_race.seed    := 501
abort_race.timeout := 300

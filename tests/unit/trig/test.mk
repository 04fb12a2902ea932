# trig unit test: baseline, detector and firing rules against the bench's model
TESTS += trig_unit
trig_unit.top     := tb_trig
trig_unit.files   := rtl/trig.v checkers/trig_chk.sv checkers/trig_bind.sv \
                     tests/unit/trig/tb_trig.sv
trig_unit.seed    := 21
trig_unit.timeout := 120

# peak unit tests: argmax with its tie rules, done latency, result hold, resets
PEAK_FILES := rtl/peak.v checkers/peak_chk.sv checkers/peak_bind.sv tests/unit/peak/tb_peak.sv

TESTS += peak_directed
peak_directed.top     := tb_peak
peak_directed.files   := $(PEAK_FILES)
peak_directed.args    := +case=directed
peak_directed.seed    := 201
peak_directed.timeout := 120

TESTS += peak_random
peak_random.top     := tb_peak
peak_random.files   := $(PEAK_FILES)
peak_random.args    := +case=random
peak_random.seed    := 202
peak_random.timeout := 120

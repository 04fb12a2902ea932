# corr unit tests: one bench, two cases, each re-checked by the NumPy model afterwards.
CORR_UNIT_FILES := rtl/sram_1p_512x16.v rtl/sram_1p_256x32.v rtl/corr.v \
                   checkers/corr_chk.sv checkers/corr_bind.sv tests/unit/corr/tb_corr.sv
CORR_UNIT_POST  := $(PYTHON) $(CURDIR)/tests/unit/corr/corr_model.py

TESTS += corr_random
corr_random.top     := tb_corr
corr_random.files   := $(CORR_UNIT_FILES)
corr_random.args    := +case=random
corr_random.seed    := 11
corr_random.post    := $(CORR_UNIT_POST)
corr_random.timeout := 300

TESTS += corr_corners
corr_corners.top     := tb_corr
corr_corners.files   := $(CORR_UNIT_FILES)
corr_corners.args    := +case=corners
corr_corners.seed    := 5
corr_corners.post    := $(CORR_UNIT_POST)
corr_corners.timeout := 300

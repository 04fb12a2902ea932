# loran_delay4 unit tests: ld4_interp against the reference model's case files, ld4_regs
# alone, and the reused units at the variant's parameters (four channels, three pairs).
L4U_DIR   := tests/loran_delay4/unit
L4U_FLAGS := -Irtl/loran_delay4

L4U_INTERP_FILES := rtl/loran_delay4/ld4_interp.v checkers/loran_delay4/ld4_interp_chk.sv \
                    checkers/loran_delay4/ld4_interp_bind.sv $(L4U_DIR)/tb_ld4_interp.sv
L4U_INTERP_GEN   := $(PYTHON) ../../$(L4U_DIR)/gen_ld4_interp_cases.py

TESTS += ld4_interp_directed
ld4_interp_directed.top     := tb_ld4_interp
ld4_interp_directed.files   := $(L4U_INTERP_FILES)
ld4_interp_directed.vflags  := $(L4U_FLAGS)
ld4_interp_directed.pre     := $(L4U_INTERP_GEN) --case directed --seed 61
ld4_interp_directed.args    := +case=directed
ld4_interp_directed.seed    := 61
ld4_interp_directed.timeout := 120

TESTS += ld4_interp_random
ld4_interp_random.top     := tb_ld4_interp
ld4_interp_random.files   := $(L4U_INTERP_FILES)
ld4_interp_random.vflags  := $(L4U_FLAGS)
ld4_interp_random.pre     := $(L4U_INTERP_GEN) --case random --seed 62 --runs 20000
ld4_interp_random.args    := +case=random
ld4_interp_random.seed    := 62
ld4_interp_random.timeout := 120

# NS_PER_SAMPLE of the SAMPLE_DIV = 768 build (ld4_top_stats): 20 x 768 = 15360
TESTS += ld4_interp_ns768
ld4_interp_ns768.top     := tb_ld4_interp
ld4_interp_ns768.files   := $(L4U_INTERP_FILES)
ld4_interp_ns768.vflags  := $(L4U_FLAGS) -GNS_PER_SAMPLE=15360
ld4_interp_ns768.pre     := $(L4U_INTERP_GEN) --case random --seed 69 --runs 5000 \
                            --ns-per-sample 15360
ld4_interp_ns768.args    := +case=random
ld4_interp_ns768.seed    := 69
ld4_interp_ns768.timeout := 120

TESTS += ld4_regs_unit
ld4_regs_unit.top     := tb_ld4_regs
ld4_regs_unit.files   := rtl/apb_reg_if.v rtl/meas_ctrl.v rtl/loran_delay4/ld4_regs.v \
                         checkers/apb_slave_chk.sv checkers/apb_reg_if_bind.sv \
                         checkers/meas_ctrl_chk.sv checkers/meas_ctrl_bind.sv \
                         checkers/loran_delay4/ld4_regs_chk.sv \
                         checkers/loran_delay4/ld4_regs_bind.sv $(L4U_DIR)/tb_ld4_regs.sv
ld4_regs_unit.vflags  := $(L4U_FLAGS)
ld4_regs_unit.seed    := 68
ld4_regs_unit.timeout := 120

# The reused units' benches of tests/unit/ at four channels and three pairs (their file lists
# are those tests' own, expanded late: tests/unit/*/test.mk are read after this file).
TESTS += ld4_adc_if
ld4_adc_if.top     := tb_adc_if
ld4_adc_if.files    = $(ADC_IF_FILES)
ld4_adc_if.vflags  := -GNUM_CHANNELS=4
ld4_adc_if.args    := +case=all
ld4_adc_if.seed    := 63
ld4_adc_if.timeout := 120

TESTS += ld4_trig
ld4_trig.top     := tb_trig
ld4_trig.files    = $(trig_unit.files)
ld4_trig.vflags  := -GNUM_CHANNELS=4
ld4_trig.seed    := 64
ld4_trig.timeout := 120

TESTS += ld4_capbuf
ld4_capbuf.top     := tb_capbuf
ld4_capbuf.files    = rtl/sram_1p_1024x32.v $(capbuf_unit.files)
ld4_capbuf.vflags  := -GNUM_CHANNELS=4
ld4_capbuf.seed    := 65
ld4_capbuf.timeout := 180

L4U_CORR_FILES = rtl/sram_1p_512x32.v rtl/sram_1p_256x48.v $(CORR_UNIT_FILES)

TESTS += ld4_corr_random
ld4_corr_random.top     := tb_corr
ld4_corr_random.files    = $(L4U_CORR_FILES)
ld4_corr_random.vflags  := -GNUM_PAIRS=3
ld4_corr_random.args    := +case=random
ld4_corr_random.seed    := 66
ld4_corr_random.post     = $(CORR_UNIT_POST)
ld4_corr_random.timeout := 300

TESTS += ld4_corr_corners
ld4_corr_corners.top     := tb_corr
ld4_corr_corners.files    = $(L4U_CORR_FILES)
ld4_corr_corners.vflags  := -GNUM_PAIRS=3
ld4_corr_corners.args    := +case=corners
ld4_corr_corners.seed    := 67
ld4_corr_corners.post     = $(CORR_UNIT_POST)
ld4_corr_corners.timeout := 300

L4U_TESTS   := ld4_interp_directed ld4_interp_random ld4_interp_ns768 ld4_regs_unit ld4_adc_if \
               ld4_trig ld4_capbuf ld4_corr_random ld4_corr_corners
BLOCK_TESTS += $(L4U_TESTS)

# Top-level tests of loran_delay: one bench, one plan and waveform per test (tests/cases),
# expected values from the reference model run as the pre step.
TOP_BENCH_FILES := $(RTL_FILES) $(CHECKER_FILES) tests/common/adc_serial_model.sv \
                   tests/top/tb_loran_delay.sv
TOP_MODEL       := $(PYTHON) ../../tests/model/loran_model.py
top_model_pre    = $(TOP_MODEL) ../../tests/cases/$(1).plan --wave ../../tests/cases/$(1).hex \
                   --out expected.txt
top_args         = +plan=expected.txt +wave=../../tests/cases/$(1).hex +test=$(1)

TESTS += top_impulse top_corners top_resets top_stats top_regs

top_impulse.top     := tb_loran_delay
top_impulse.files   := $(TOP_BENCH_FILES)
top_impulse.pre     := $(call top_model_pre,top_impulse)
top_impulse.args    := $(call top_args,top_impulse)
top_impulse.timeout := 600

top_corners.top     := tb_loran_delay
top_corners.files   := $(TOP_BENCH_FILES)
top_corners.pre     := $(call top_model_pre,top_corners)
top_corners.args    := $(call top_args,top_corners)
top_corners.post    := $(TOP_MODEL) ../../tests/cases/top_corners.plan --fft .
top_corners.timeout := 600

top_resets.top      := tb_loran_delay
top_resets.files    := $(TOP_BENCH_FILES)
top_resets.pre      := $(call top_model_pre,top_resets)
top_resets.args     := $(call top_args,top_resets)
top_resets.timeout  := 600

# 40 full measurements of 2048 sample periods each: run at the shortest legal sample period,
# which changes nothing in the sample stream the lags are computed from.
top_stats.top       := tb_loran_delay
top_stats.files     := $(TOP_BENCH_FILES)
top_stats.vflags    := -GSAMPLE_DIV=768
top_stats.pre       := $(call top_model_pre,top_stats)
top_stats.args      := $(call top_args,top_stats)
top_stats.timeout   := 1500

top_regs.top        := tb_loran_delay
top_regs.files      := $(TOP_BENCH_FILES)
top_regs.pre        := $(call top_model_pre,top_regs)
top_regs.args       := $(call top_args,top_regs)
top_regs.timeout    := 300

# ABORT on each clock around the trigger sample's entry and around the end of the last sweep,
# each followed by the register checks, with normal measurements between.
TESTS += top_aborts
top_aborts.top      := tb_loran_delay
top_aborts.files    := $(TOP_BENCH_FILES)
top_aborts.pre      := $(call top_model_pre,top_aborts)
top_aborts.args     := $(call top_args,top_aborts)
top_aborts.timeout  := 600

# ABORT completed on each clock around a software trigger's tagged sample, then a record that
# completes before its correlation window, against a bench model.
TESTS += abort_race
abort_race.top      := tb_abort_race
abort_race.files    := $(RTL_FILES) $(CHECKER_FILES) tests/common/adc_serial_model.sv \
                       tests/top/tb_abort_race.sv
abort_race.seed     := 501
abort_race.timeout  := 300

# After an ARM and ten idle clocks, a SOFT_RESET write with a locked-register write or a STATUS
# read back to back: the write is taken, STATUS reads nothing armed.
TESTS += top_softreset_b2b
top_softreset_b2b.top     := tb_loran_delay
top_softreset_b2b.files   := $(TOP_BENCH_FILES)
top_softreset_b2b.pre     := $(call top_model_pre,top_softreset_b2b)
top_softreset_b2b.args    := $(call top_args,top_softreset_b2b)
top_softreset_b2b.timeout := 300

# STATUS polled back to back on every clock around four publishes, alternately out of range
# and in range: no word shows RESULT_VALID with the earlier result's OUT_OF_RANGE.
TESTS += top_result_publish
top_result_publish.top     := tb_loran_delay
top_result_publish.files   := $(TOP_BENCH_FILES)
top_result_publish.pre     := $(call top_model_pre,top_result_publish)
top_result_publish.args    := $(call top_args,top_result_publish)
top_result_publish.timeout := 300

# Constrained-random plans on fixed seeds, checked by the reference model; built at the
# shortest legal sample period, which changes no checked value (the sample stream and every
# register value are counted in samples, the bench's timing in the build's period).
TESTS += top_random_s1 top_random_s2
define TOP_RANDOM
$(1).top     := tb_loran_delay
$(1).files   := $$(TOP_BENCH_FILES)
$(1).vflags  := -GSAMPLE_DIV=768
$(1).pre     := $$(call top_model_pre,$(1))
$(1).args    := $$(call top_args,$(1))
$(1).timeout := $(2)
endef
$(eval $(call TOP_RANDOM,top_random_s1,600))
$(eval $(call TOP_RANDOM,top_random_s2,600))

# One long seed outside `make test`: make top-random-long
$(eval $(call TOP_RANDOM,top_random_long,5400))
.PHONY: top-random-long
top-random-long:
	$(MAKE) run-top_random_long TESTS=top_random_long BUILD=$(BUILD)
	$(call tests_passed,top_random_long)

# Measurements whose record completes before the window, STATUS polled back to back across
# each end from an even and an odd clock: the end and the new result show in the same word
# (top_end_publish), also under AUTO_REARM with the previous result's opposite OUT_OF_RANGE
# held (top_end_rearm). Publishes met by an ABORT or a SOFT_RESET written to complete on the
# win_done clock or the clock after, with the previous result unread and read: no RESULT
# cause, no overrun (top_publish_met). Built at the shortest legal sample period: every clock
# checked is counted from the sample strobe inside its period.
TESTS += top_end_publish top_end_rearm top_publish_met
define TOP_PERIOD_768
$(1).top     := tb_loran_delay
$(1).files   := $$(TOP_BENCH_FILES)
$(1).vflags  := -GSAMPLE_DIV=768
$(1).pre     := $$(call top_model_pre,$(1))
$(1).args    := $$(call top_args,$(1))
$(1).timeout := 300
endef
$(eval $(call TOP_PERIOD_768,top_end_publish))
$(eval $(call TOP_PERIOD_768,top_end_rearm))
$(eval $(call TOP_PERIOD_768,top_publish_met))

# One-clock hard resets (rst_n sampled low at one edge), each followed by every register and
# output pin at its reset value (+reset_check: read in period 0, before sample 0 is tagged) and
# a measurement against the model: in ACQUIRE mid-frame, on the sample strobe, mid-sweep and in
# the last sweep while the peak runs (top_reset1_acquire); with the reset edge on the clock
# that raises win_done, the win_done clock, the clock between and the publish clock
# (top_reset1_publish); on the clock after a publish, and on the publish clock of a measurement
# whose record is complete (top_reset1_end); with a result, a record, an interrupt and sticky
# errors held and the registers away from their reset values, the reset edge meeting an access:
# a BUF_DATA and a CORR_DATA readback in their wait states and an ARM write completing
# (top_reset1_regs), a BUF_INDEX write completing and an IRQ_ENABLE write one clock before
# (top_reset1_writes), each given as +reset_access<k>=write:address:data:clocks for the k-th
# hard reset of the plan (clocks: the access-phase edge that the reset meets); the first reset
# out of the random initial state lasting one clock (top_reset1_first). Built at the shortest
# legal sample period, like top_stats: the plans' clocks are counted in it.
RESET1_TESTS := top_reset1_acquire top_reset1_publish top_reset1_end top_reset1_regs \
                top_reset1_writes top_reset1_first
TESTS += $(RESET1_TESTS)
$(foreach t,$(RESET1_TESTS),$(eval $(call TOP_PERIOD_768,$(t))))
$(foreach t,$(RESET1_TESTS),$(eval $(t).args += +reset_check))
top_reset1_regs.args   += +reset_access1=0:044:0:1 +reset_access2=0:04c:0:2 \
                          +reset_access3=1:004:301:1
top_reset1_writes.args += +reset_access1=1:040:123:1 +reset_access2=1:00c:5:2
top_reset1_first.args  += +first_reset_clocks=1
top_reset1_first.seed  := 17

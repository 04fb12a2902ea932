# loran_delay4 top-level tests: one bench, one plan and waveform per test
# (tests/cases/loran_delay4), expected values from ld4_model.py run as the pre step.
L4_BENCH_FILES := $(call block_rtl,loran_delay4) $(call block_chk,loran_delay4) \
                  tests/common/adc_serial_model.sv tests/loran_delay4/tb_loran_delay4.sv
L4_MODEL       := $(PYTHON) ../../tests/loran_delay4/ld4_model.py
L4_CASES       := ../../tests/cases/loran_delay4

# name, SAMPLE_DIV of the build, timeout in seconds (about 2.5 x the wall clock seen on a
# loaded machine: a 2048-sample measurement simulates in 40..90 s with every checker bound)
define L4_TOP_TEST
TESTS += $(1)
BLOCK_TESTS += $(1)
$(1).top     := tb_loran_delay4
$(1).files   := $$(L4_BENCH_FILES)
$(1).vflags  := -Irtl/loran_delay4 $(if $(filter-out 1136,$(2)),-GSAMPLE_DIV=$(2))
$(1).pre     := $$(L4_MODEL) $$(L4_CASES)/$(1).plan --wave $$(L4_CASES)/$(1).hex \
                --sample-div $(2) --out expected.txt
$(1).args    := +plan=expected.txt +wave=$$(L4_CASES)/$(1).hex +test=$(1)
$(1).timeout := $(3)
endef

# At the default SAMPLE_DIV: the latency figures, the nanosecond scale of 22720, the start
# period of 1136 across resets, CONFIG's reset value.
$(eval $(call L4_TOP_TEST,ld4_top_impulse,1136,450))
$(eval $(call L4_TOP_TEST,ld4_top_frac,1136,450))
$(eval $(call L4_TOP_TEST,ld4_top_resets,1136,450))
$(eval $(call L4_TOP_TEST,ld4_top_regs,1136,450))
# At the shortest legal period, one shared build: every checked value is counted in
# samples but the nanoseconds and CONFIG, which the model scales with the build.
$(eval $(call L4_TOP_TEST,ld4_top_corners,768,600))
$(eval $(call L4_TOP_TEST,ld4_top_aborts,768,600))
# Eight noisy impulses with random fractional delays on fixed seeds: 24 pairs.
$(eval $(call L4_TOP_TEST,ld4_top_stats,768,900))
# The lock after ARM, ABORT and SOFT_RESET, access by access; STATUS polled on every clock
# around four publishes, and across three measurement ends on the publish clock; publishes
# met by an ABORT after ready, with the result unread and read.
$(eval $(call L4_TOP_TEST,ld4_top_unlock,768,300))
$(eval $(call L4_TOP_TEST,ld4_top_status_poll,768,450))
$(eval $(call L4_TOP_TEST,ld4_top_end_poll,768,450))
$(eval $(call L4_TOP_TEST,ld4_top_abort_publish,768,450))
# One-clock hard resets (rst_n low on one edge) in the sweeps, around the peak, the
# interpolation and the publish, and in a readback with a result shown; the first reset out
# of the random initial state lasting one clock, at the default SAMPLE_DIV (CONFIG's reset
# value). After each reset the bench checks the pins and registers against their reset
# values, then a measurement against the model.
$(eval $(call L4_TOP_TEST,ld4_top_reset_sweep,768,300))
$(eval $(call L4_TOP_TEST,ld4_top_reset_publish,768,300))
$(eval $(call L4_TOP_TEST,ld4_top_reset_read,768,300))
$(eval $(call L4_TOP_TEST,ld4_top_reset_first,1136,300))
ld4_top_reset_sweep.args += +reset_check
ld4_top_reset_publish.args += +reset_check
ld4_top_reset_read.args += +reset_check +cut_readback
ld4_top_reset_first.args += +reset_check +first_reset_clocks=1

# The tone case's record, dumped by the bench, checked through its spectrum.
ld4_top_corners.post := $(L4_MODEL) $(L4_CASES)/ld4_top_corners.plan --fft .
# The model's interpolation checked first against the worked examples of the specification.
ld4_top_frac.pre := $(L4_MODEL) --self-test && $(ld4_top_frac.pre)

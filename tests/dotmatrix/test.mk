# dotmatrix tests: one bench (APB master, result-port driver, cycle-accurate reference model
# of doc/dotmatrix.rst, board model of the column chain and rows) and one case per test; the
# block's bound checkers are compiled in. The formatter sweeps read the table that
# tests/dotmatrix/gen_fmt_cases.py writes, after checking that it is current.
DMV_BENCH_FILES = $(call block_rtl,dotmatrix) $(call block_chk,dotmatrix) tests/dotmatrix/tb_dotmatrix.sv
DMV_VFLAGS      := -Irtl/dotmatrix -Itests/dotmatrix
DMV_TABLE_CHECK := $(PYTHON) ../../tests/dotmatrix/gen_fmt_cases.py --check \
                   ../../tests/cases/dotmatrix/fmt_strings.txt

# name, case, seed, timeout, extra build flags, extra run arguments, pre step
define DMV_TEST
$(1).top     := tb_dotmatrix
$(1).files   = $$(DMV_BENCH_FILES)
$(1).vflags  := $(DMV_VFLAGS) $(5)
$(1).args    := +case=$(2) $(6)
$(1).seed    := $(3)
$(1).timeout := $(4)
$(1).pre     := $(7)
endef

DMV_TESTS := dm_regs dm_basic dm_fmt_samples dm_fmt_us dm_fmt_mm dm_fmt_sound1 \
             dm_fmt_sound15000 dm_fmt_sound65535 dm_fmt_flags dm_fmt_timing dm_font \
             dm_scroll dm_pixel dm_bright dm_timing dm_underrun dm_reset dm_random_s1 \
             dm_random_s2 dm_cols8 dm_cols50 dm_cols256 dm_reset1 dm_reset1_first
TESTS       += $(DMV_TESTS)
BLOCK_TESTS += $(DMV_TESTS)

$(eval $(call DMV_TEST,dm_regs,regs,7,120))
$(eval $(call DMV_TEST,dm_basic,basic,11,120))
$(eval $(call DMV_TEST,dm_fmt_samples,fmt,13,120,,+fmt_mode=0,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_us,fmt,17,120,,+fmt_mode=1,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_mm,fmt,19,120,,+fmt_mode=2 +fmt_sound=3430,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_sound1,fmt,23,120,,+fmt_mode=2 +fmt_sound=1,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_sound15000,fmt,29,120,,+fmt_mode=2 +fmt_sound=15000,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_sound65535,fmt,31,120,,+fmt_mode=2 +fmt_sound=65535,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_flags,fmt,37,120,,+fmt_flags=1,$(DMV_TABLE_CHECK)))
$(eval $(call DMV_TEST,dm_fmt_timing,fmt_timing,41,120))
$(eval $(call DMV_TEST,dm_font,font,43,120))
$(eval $(call DMV_TEST,dm_scroll,scroll,47,120))
$(eval $(call DMV_TEST,dm_pixel,pixel,53,120))
$(eval $(call DMV_TEST,dm_bright,bright,59,120))
$(eval $(call DMV_TEST,dm_timing,timing,61,120))
$(eval $(call DMV_TEST,dm_underrun,underrun,67,120))
$(eval $(call DMV_TEST,dm_reset,reset,71,120))
$(eval $(call DMV_TEST,dm_random_s1,random,73,120,,+ops=4000))
$(eval $(call DMV_TEST,dm_random_s2,random,79,120,,+ops=4000))
$(eval $(call DMV_TEST,dm_cols8,random,83,120,-GCOLS=8,+ops=2500))
$(eval $(call DMV_TEST,dm_cols50,random,89,120,-GCOLS=50,+ops=2500))
$(eval $(call DMV_TEST,dm_cols256,random,97,120,-GCOLS=256,+ops=1500))
# Hard resets one clock long: while the display scans, scrolls, the formatter runs and swaps
# are pending (three drawn clocks each), and out of the random initial state.
$(eval $(call DMV_TEST,dm_reset1,reset1,101,120))
$(eval $(call DMV_TEST,dm_reset1_first,reset1_first,103,120,,+first_reset=1))

# Long run outside `make test`: make dm-long (a long random seed)
$(eval $(call DMV_TEST,dm_random_long,random,4711,1800,,+ops=200000))
.PHONY: dm-long
dm-long:
	$(MAKE) run-dm_random_long TESTS="dm_random_long" BUILD=$(BUILD)
	$(call tests_passed,dm_random_long)

# pdm_rx tests: one bench (stereo PDM microphone models, APB master, cycle-accurate
# reference model of doc/pdm_rx.rst) and one case per test; the block's bound checkers are
# compiled in. Stimulus: tests/cases/pdm_rx/, made by tests/pdm_rx/gen_pdm_cases.py.
PDM_BENCH_FILES = $(call block_rtl,pdm_rx) $(call block_chk,pdm_rx) tests/pdm_rx/tb_pdm_rx.sv
PDM_VFLAGS      := -Irtl/pdm_rx -Itests/pdm_rx
PDM_MEASURE     := $(PYTHON) ../../tests/pdm_rx/pdm_measure.py

# name, case, seed, timeout, extra build flags, extra run arguments, post step
define PDM_TEST
$(1).top     := tb_pdm_rx
$(1).files   = $$(PDM_BENCH_FILES)
$(1).vflags  := $(PDM_VFLAGS) $(5)
$(1).args    := +case=$(2) $(6)
$(1).seed    := $(3)
$(1).timeout := $(4)
$(1).post    := $(7)
endef

PDM_TESTS := pdm_basic pdm_k48 pdm_snr_default pdm_snr_k48 pdm_response pdm_regs pdm_restart \
             pdm_reset pdm_fifo pdm_stuck pdm_chen pdm_stimuli pdm_random_s1 pdm_random_s2 \
             pdm_l2_basic pdm_l2_k48 pdm_l2_regs pdm_l2_fifo pdm_l2_random pdm_depth32 \
             pdm_k48_r43 pdm_l2_k48_r43 pdm_snr_k48_r43 pdm_onfly pdm_l2_onfly pdm_flush_edge \
             pdm_l2_flush_edge pdm_restart_edge pdm_l2_restart_edge pdm_muted_edge \
             pdm_l2_muted_edge pdm_reset1_fullscale pdm_reset1 pdm_l2_reset1 pdm_first_reset \
             pdm_first_reset_s2 pdm_l2_first_reset
TESTS       += $(PDM_TESTS)
BLOCK_TESTS += $(PDM_TESTS)

$(eval $(call PDM_TEST,pdm_basic,basic,7,120))
$(eval $(call PDM_TEST,pdm_k48,k48,8,120))
$(eval $(call PDM_TEST,pdm_snr_default,snr_default,9,180,,+sets=4200 +dump,$(PDM_MEASURE) snr --name pdm_snr_default --clocks 1136))
$(eval $(call PDM_TEST,pdm_snr_k48,snr_k48,10,180,,+sets=4200 +dump,$(PDM_MEASURE) snr --name pdm_snr_k48 --clocks 1024))
$(eval $(call PDM_TEST,pdm_response,response,11,120,,,$(PDM_MEASURE) response))
$(eval $(call PDM_TEST,pdm_regs,regs,12,120))
$(eval $(call PDM_TEST,pdm_restart,restart,13,120,,+count=60))
$(eval $(call PDM_TEST,pdm_reset,reset,14,120,,+count=8))
$(eval $(call PDM_TEST,pdm_fifo,fifo,15,120))
$(eval $(call PDM_TEST,pdm_stuck,stuck,16,120))
$(eval $(call PDM_TEST,pdm_chen,chen,17,120,,+count=30))
$(eval $(call PDM_TEST,pdm_stimuli,stimuli,18,120))
$(eval $(call PDM_TEST,pdm_random_s1,random,21,120,,+count=12))
$(eval $(call PDM_TEST,pdm_random_s2,random,22,120,,+count=12))
$(eval $(call PDM_TEST,pdm_l2_basic,basic,31,120,-GNUM_LINES=2,+sets=200))
$(eval $(call PDM_TEST,pdm_l2_k48,k48,32,120,-GNUM_LINES=2,+sets=200))
$(eval $(call PDM_TEST,pdm_l2_regs,regs,33,120,-GNUM_LINES=2))
$(eval $(call PDM_TEST,pdm_l2_fifo,fifo,34,120,-GNUM_LINES=2))
$(eval $(call PDM_TEST,pdm_l2_random,random,35,120,-GNUM_LINES=2,+count=10))
$(eval $(call PDM_TEST,pdm_depth32,fifo,36,120,-GFIFO_DEPTH=32))
# The 48 kHz-class setting of the targets (DIV 12, R 43, D 2), changes on the fly between the
# settings, and the exact edges of section 4.1 (a set on a restart or stop edge), section 7
# (a flush on the edge of a push, FIFO_STATUS back to back) and section 5.7 (MUTED)
$(eval $(call PDM_TEST,pdm_k48_r43,k48_r43,37,120))
$(eval $(call PDM_TEST,pdm_l2_k48_r43,k48_r43,38,120,-GNUM_LINES=2,+sets=200))
PDM_SNR_R43 := $(PDM_MEASURE) snr --name pdm_snr_k48_r43 --clocks 1032 --div 12 \
               --stimulus-a tone1k_a_d12 --stimulus-b tone1k_b_d12
$(eval $(call PDM_TEST,pdm_snr_k48_r43,snr_k48_r43,39,180,,+sets=4200 +dump,$(PDM_SNR_R43)))
$(eval $(call PDM_TEST,pdm_onfly,onfly,40,120,,+count=12))
$(eval $(call PDM_TEST,pdm_l2_onfly,onfly,41,120,-GNUM_LINES=2,+count=8))
$(eval $(call PDM_TEST,pdm_flush_edge,flush_edge,42,120,,+count=24))
$(eval $(call PDM_TEST,pdm_l2_flush_edge,flush_edge,43,120,-GNUM_LINES=2,+count=24))
$(eval $(call PDM_TEST,pdm_restart_edge,restart_edge,44,120,,+count=14))
$(eval $(call PDM_TEST,pdm_l2_restart_edge,restart_edge,45,120,-GNUM_LINES=2,+count=14))
$(eval $(call PDM_TEST,pdm_muted_edge,muted_edge,46,120))
$(eval $(call PDM_TEST,pdm_l2_muted_edge,muted_edge,47,120,-GNUM_LINES=2))
# One-clock resets (section 9): the full-scale case, resets at drawn phases of the operation,
# and the first reset out of the random initial state lasting one clock
$(eval $(call PDM_TEST,pdm_reset1_fullscale,reset1_fullscale,48,120))
$(eval $(call PDM_TEST,pdm_reset1,reset1,49,120,,+count=24))
$(eval $(call PDM_TEST,pdm_l2_reset1,reset1,50,120,-GNUM_LINES=2,+count=24))
$(eval $(call PDM_TEST,pdm_first_reset,first_reset,51,120,,+first_reset=1))
$(eval $(call PDM_TEST,pdm_first_reset_s2,first_reset,53,120,,+first_reset=1))
$(eval $(call PDM_TEST,pdm_l2_first_reset,first_reset,52,120,-GNUM_LINES=2,+first_reset=1))

# Long run outside `make test`: make pdm-long (a long random seed on both line counts)
$(eval $(call PDM_TEST,pdm_random_long,random,4242,1800,,+count=300 +watchdog=400000000))
$(eval $(call PDM_TEST,pdm_l2_random_long,random,4243,1800,-GNUM_LINES=2,+count=200 +watchdog=400000000))
.PHONY: pdm-long
pdm-long:
	$(MAKE) run-pdm_random_long run-pdm_l2_random_long \
	  TESTS="pdm_random_long pdm_l2_random_long" BUILD=$(BUILD)
	$(call tests_passed,pdm_random_long pdm_l2_random_long)
	$(call tests_passed,pdm_random_long pdm_l2_random_long)

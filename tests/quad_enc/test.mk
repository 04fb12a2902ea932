# quad_enc tests: one bench (encoder models, APB master, cycle-accurate reference model of
# doc/quad_enc.rst) and one case per test; the block's bound checkers are compiled in.
QE_BENCH_FILES = $(call block_rtl,quad_enc) $(call block_chk,quad_enc) tests/quad_enc/qe_ref_model.sv \
                 tests/quad_enc/qe_encoder.sv tests/quad_enc/tb_quad_enc.sv
QE_VFLAGS      := -Irtl/quad_enc

# name, case, seed, timeout, extra build flags, extra run arguments
define QE_TEST
$(1).top     := tb_quad_enc
$(1).files   = $$(QE_BENCH_FILES)
$(1).vflags  := $(QE_VFLAGS) $(5)
$(1).args    := +case=$(2) $(6)
$(1).seed    := $(3)
$(1).timeout := $(4)
endef

QE_TESTS := qe_regs qe_motion qe_filter qe_rate qe_events qe_wrap_edges qe_index qe_compare \
            qe_stall_snap qe_random_s1 qe_random_s2 qe_random_edges qe_axes1 qe_axes8 qe_reset1 \
            qe_reset1_first
TESTS       += $(QE_TESTS)
BLOCK_TESTS += $(QE_TESTS)

$(eval $(call QE_TEST,qe_regs,regs,7,120))
$(eval $(call QE_TEST,qe_motion,motion,11,120))
$(eval $(call QE_TEST,qe_filter,filter,13,120))
$(eval $(call QE_TEST,qe_rate,rate,17,120))
$(eval $(call QE_TEST,qe_events,events,19,120))
$(eval $(call QE_TEST,qe_wrap_edges,wrap_edges,47,120))
$(eval $(call QE_TEST,qe_index,index,23,120))
$(eval $(call QE_TEST,qe_compare,compare,29,120))
$(eval $(call QE_TEST,qe_stall_snap,stall_snap,31,120))
$(eval $(call QE_TEST,qe_random_s1,random,41,120,,+ops=100000))
$(eval $(call QE_TEST,qe_random_s2,random,42,120,,+ops=100000))
# PRESET, CMP0, CMP1 and CPR drawn near the position limits, so that LOADs put the random
# motion across the linear and modulo wraps (section 4.4)
$(eval $(call QE_TEST,qe_random_edges,random,48,120,,+ops=200000 +edge_values=1))
$(eval $(call QE_TEST,qe_axes1,smoke,43,120,-GNUM_AXES=1,+ops=5000))
$(eval $(call QE_TEST,qe_axes8,smoke,44,120,-GNUM_AXES=8,+ops=5000))
# Hard resets one clock long: while the axes count (drawn clocks), on every edge of a pending
# snapshot or compare, and out of the random initial state.
$(eval $(call QE_TEST,qe_reset1,reset1,45,120))
$(eval $(call QE_TEST,qe_reset1_first,reset1_first,46,120,,+first_reset=1))

# Long runs outside `make test`: make qe-long (a long random seed, and the filter at
# N = 255, PRESCALE = 65535)
$(eval $(call QE_TEST,qe_random_long,random,4242,1800,,+ops=3000000 +watchdog=400000000))
$(eval $(call QE_TEST,qe_filter_long,filter_long,4243,1800,,+watchdog=200000000))
.PHONY: qe-long
qe-long:
	$(MAKE) run-qe_random_long run-qe_filter_long TESTS="qe_random_long qe_filter_long" \
	  BUILD=$(BUILD)
	$(call tests_passed,qe_random_long qe_filter_long)

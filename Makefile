# loran_delay and its companion blocks: lint, unit and top-level tests, elaboration checks.
# Each test is declared in a tests/**/test.mk fragment (see tests/README.md); each companion
# block has its own file lists (rtl/<block>/<block>.f, checkers/<block>/checkers.f).

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD       ?= build
TOP         := loran_delay
NPROC       := $(shell nproc 2>/dev/null || echo 2)
JOBS        ?= $(NPROC)
PYTHON      ?= python3
export TMPDIR := /tmp

RTL_FILES     := $(shell sed -e 's/\#.*//' rtl/rtl.f)
MODEL_FILES   := $(wildcard tests/models/*.v)
CHECKER_FILES := $(shell sed -e 's/\#.*//' checkers/checkers.f 2>/dev/null)
HDL_FILES     := $(sort $(shell find rtl checkers tests formal flow -type f \
                   \( -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.svh' \)))

# Companion blocks: each its own top, with its file lists, tests, proofs and flow settings.
BLOCKS        := pdm_rx dotmatrix uart_stream quad_enc loran_delay4
block_rtl      = $(shell sed -e 's/\#.*//' rtl/$(1)/$(1).f)
block_chk      = $(shell sed -e 's/\#.*//' checkers/$(1)/checkers.f)
block_inc      = -Irtl -Irtl/$(1)
# Blocks with SRAM macros: lint reads the macro models, elab the macro blackboxes.
MACRO_BLOCKS  := loran_delay4
block_models   = $(if $(filter $(1),$(MACRO_BLOCKS)),$(MODEL_FILES))
block_bbox     = $(if $(filter $(1),$(MACRO_BLOCKS)),flow/sram_macros_bb.v)

# Tests whose failure is a listed known issue (README, "Known issues"): reported, not fatal.
KNOWN_FAIL := pdm_snr_k48

# BLOCK_TESTS: the companion blocks' tests, which join coverage at each block's release.
TESTS :=
BLOCK_TESTS :=
include $(sort $(wildcard tests/*/test.mk tests/unit/*/test.mk tests/*/*/test.mk))

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                       --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Itests/common \
                       -j 2 --output-split 20000 -CFLAGS -O2
SIM_RUN_FLAGS       := +verilator+rand+reset+2

# formal proofs, mutants and coverage use the flags above
include formal/formal.mk
include tests/mutants/mutants.mk
include tests/coverage.mk
include tests/gls/gls.mk

FLOW_PHONY := synth floorplan pnr pnr-report
.PHONY: $(FLOW_PHONY) all lint lint-verilator lint-checkers lint-slang lint-format format \
        test elab clean lint-unit $(addprefix run-,$(TESTS))

.DEFAULT_GOAL := all
all: lint test elab formal coverage mutants

# ---------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang on the design and on the checkers; Verible format check
lint: lint-verilator lint-checkers lint-slang lint-format $(addprefix lint-,$(BLOCKS))
	@echo "lint: all checks passed"

lint-verilator:
	verilator --lint-only -Wall -Irtl lint/verilator.vlt $(RTL_FILES) $(MODEL_FILES) \
	  --top-module $(TOP)

lint-checkers:
	verilator --lint-only -Wall --timing -Irtl lint/verilator.vlt $(RTL_FILES) \
	  $(MODEL_FILES) $(CHECKER_FILES) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -Irtl $(RTL_FILES) $(MODEL_FILES) $(CHECKER_FILES) \
	  -Wextra --error-limit=0 -Werror

lint-format:
	@bad=0; for f in $(HDL_FILES); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint-format: $$f is not formatted"; bad=1; }; \
	done; [ $$bad = 0 ]

# One unit on its own while it is written: make lint-unit UNIT=corr
# (a companion block's unit: make lint-unit UNIT=qe_filter BLOCK=quad_enc)
lint-unit:
	verilator --lint-only -Wall $(if $(BLOCK),$(call block_inc,$(BLOCK)),-Irtl) lint/verilator.vlt \
	  $(if $(BLOCK),$(call block_rtl,$(BLOCK)),$(RTL_FILES) $(MODEL_FILES)) --top-module $(UNIT)

# A companion block: Verilator -Wall on the design, then with its checkers, then slang.
define BLOCK_LINT
.PHONY: lint-$(1) elab-$(1)
lint-$(1):
	verilator --lint-only -Wall $(call block_inc,$(1)) lint/verilator.vlt $$(call block_rtl,$(1)) \
	  $(call block_models,$(1)) --top-module $(1)
	verilator --lint-only -Wall --timing $(call block_inc,$(1)) lint/verilator.vlt \
	  $$(call block_rtl,$(1)) $(call block_models,$(1)) $$(call block_chk,$(1)) --top-module $(1)
	slang --top $(1) $(call block_inc,$(1)) $$(call block_rtl,$(1)) $(call block_models,$(1)) \
	  $$(call block_chk,$(1)) -Wextra --error-limit=0 -Werror

elab-$(1):
	mkdir -p $(BUILD)/elab-$(1)
	yosys -l $(BUILD)/elab-$(1)/yosys.log -p "read_slang $(call block_inc,$(1)) $(call block_bbox,$(1)) \
	  $$(call block_rtl,$(1)) --top $(1); hierarchy -check -top $(1); proc; flatten; \
	  opt_clean; check -assert; select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr \
	  t:\$$$$sr; select -assert-none a:init; stat" > /dev/null
	@grep -q "Found and reported 0 problems" $(BUILD)/elab-$(1)/yosys.log
	@echo "elab-$(1): no latch, loop, undriven or multiply driven net, no initial value"
endef
# lint-block / elab-block BLOCK=name: a block that is not yet in BLOCKS, while it is written
$(foreach b,$(sort $(BLOCKS) $(BLOCK)),$(eval $(call BLOCK_LINT,$(b))))
lint-block: lint-$(BLOCK)
elab-block: elab-$(BLOCK)

format:
	verible-verilog-format --inplace $(HDL_FILES)

# ---------------------------------------------------------------------------------------
# elab: Yosys reads the whole design and must find no latch, loop, undriven or multiply
# driven net, and no register initial value.
elab: $(addprefix elab-,$(BLOCKS))
	mkdir -p $(BUILD)/elab
	yosys -l $(BUILD)/elab/yosys.log -p "read_slang -Irtl flow/sram_macros_bb.v \
	  $(RTL_FILES) --top $(TOP); hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  select -assert-none a:init; stat" > /dev/null
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/yosys.log
	@echo "elab: no latch, loop, undriven or multiply driven net, no initial value"

# ---------------------------------------------------------------------------------------
# test: every declared test, built and run in parallel, then one summary line.
# A test passes when its simulation exits 0, prints a line starting with PASS, prints no
# line starting with FAIL, and its optional post step exits 0.
# Tests of one bench with the same top, files and build flags share one build: the first
# such test's (compiling is most of a short test's time).
test_empty :=
test_space := $(test_empty) $(test_empty)
test_sig    = $(subst $(test_space),|,$(strip $($(1).top) $($(1).vflags) $($(1).files)))
$(foreach t,$(TESTS),$(eval $(t).sig := $(call test_sig,$(t))))
$(foreach t,$(TESTS),$(eval $(t).owner := $(firstword $(foreach u,$(TESTS),$(if $(filter $($(t).sig),$($(u).sig)),$(u))))))
test_owner  = $($(1).owner)

define TEST_BUILD
$(BUILD)/$(1)/obj/V$($(1).top): $($(1).files) $(MODEL_FILES) $(wildcard tests/common/*.sv) \
    $(wildcard rtl/*.vh rtl/*/*.vh tests/*/*.svh tests/*/*/*.svh)
	@mkdir -p $(BUILD)/$(1)
	verilator $(VERILATOR_SIM_FLAGS) $($(1).vflags) --top-module $($(1).top) \
	  $(MODEL_FILES) $($(1).files) \
	  -Mdir $(BUILD)/$(1)/obj -o V$($(1).top) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

define TEST_RULES
run-$(1): $(BUILD)/$(call test_owner,$(1))/obj/V$($(1).top)
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/result
	@cd $(BUILD)/$(1) && { \
	  ok=1; \
	  $(if $($(1).pre),( $($(1).pre) ) > pre.log 2>&1 || { ok=0; echo "FAIL pre step" >> sim.log; };,) \
	  timeout $(or $($(1).timeout),600) ../$(call test_owner,$(1))/obj/V$($(1).top) $(SIM_RUN_FLAGS) \
	    +verilator+seed+$(or $($(1).seed),1) $($(1).args) > sim.log 2>&1 || ok=0; \
	  grep -q '^PASS' sim.log || ok=0; \
	  ! grep -q '^FAIL' sim.log || ok=0; \
	  $(if $($(1).post),( $($(1).post) ) > post.log 2>&1 || ok=0;,) \
	  if [ $$$$ok = 1 ]; then echo PASS > result; else echo FAIL > result; fi; \
	  echo "$$$$(cat result) $(1)"; \
	}
endef
$(foreach t,$(TESTS),$(if $(filter $(t),$(call test_owner,$(t))),$(eval $(call TEST_BUILD,$(t)))))
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

# A long run outside `make test` fails when one of its tests did not pass:
# $(call tests_passed,name ...) as the last line of its target.
tests_passed = @for t in $(1); do [ "$$(cat $(BUILD)/$$t/result 2>/dev/null)" = PASS ] \
  || { echo "FAILED $$t: see $(BUILD)/$$t/"; exit 1; }; done

# run one test: make run-corr_random ; all tests: make test
test:
	@rm -f $(addsuffix /result,$(addprefix $(BUILD)/,$(TESTS)))
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(TESTS)) || true
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(BUILD)/$$t/result 2>/dev/null || echo FAIL); \
	  if [ "$$r" = PASS ]; then pass=$$((pass+1)); \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then known=$$((known+1)); \
	    echo "KNOWN-ISSUE FAIL $$t (listed in README)"; \
	  else fail=$$((fail+1)); echo "FAILED $$t: see $(BUILD)/$$t/"; fi; \
	done; \
	grep -h '^MEASURE' $(addsuffix /sim.log,$(addprefix $(BUILD)/,$(TESTS))) 2>/dev/null \
	  | sort -u || true; \
	echo "$$known known-issue tests failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ] && [ $$((pass+known)) = $(words $(TESTS)) ] && [ $(words $(TESTS)) -gt 0 ]

# ---------------------------------------------------------------------------------------
# synth / pnr: the OpenROAD flow on IHP SG13G2, outside the per-landing checks.
# loran_delay by default; a companion block with BLOCK=name (flow/<block>/config.mk).
FLOW_CONFIG = $(if $(BLOCK),flow/$(BLOCK)/config.mk,flow/config.mk)
FLOW_WORK   = $(BUILD)/pnr$(if $(BLOCK),-$(BLOCK))
ORFS = $(MAKE) -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(FLOW_CONFIG) \
       PROJECT_DIR=$(CURDIR) WORK_HOME=$(CURDIR)/$(FLOW_WORK) NUM_CORES=$(NPROC)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME (OpenROAD flow scripts) is not set"; exit 1; }
	mkdir -p $(FLOW_WORK)
	$(ORFS) synth

# Synthesis and floorplan: the first timing report (ideal clocks) in reports/.../2_floorplan_final.rpt
floorplan:
	@test -n "$(FLOW_HOME)" || { echo "floorplan: FLOW_HOME (OpenROAD flow scripts) is not set"; exit 1; }
	mkdir -p $(FLOW_WORK)
	$(ORFS) floorplan

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME (OpenROAD flow scripts) is not set"; exit 1; }
	mkdir -p $(FLOW_WORK)
	$(ORFS)
	$(MAKE) --no-print-directory pnr-report

# Routed nets, router DRC count and worst slack per corner of the finished layout.
pnr-report:
	@test -n "$(FLOW_HOME)" || { echo "pnr-report: FLOW_HOME (OpenROAD flow scripts) is not set"; exit 1; }
	@$(ORFS) run RUN_SCRIPT=$(CURDIR)/flow/pnr_report.tcl 2>&1 | grep -E '^pnr-report:|ERROR|Error'

clean:
	rm -rf $(BUILD)

# coverage: every declared test rebuilt with Verilator line, branch and cover-property
# coverage in $(BUILD)/cov/<test>/, run, merged; RTL line and branch coverage must reach
# COV_GOAL percent and every cover property of the checkers must be hit or waived.
COV_DIR     := $(BUILD)/cov
COV_GOAL    := 90
COV_WAIVERS := tests/coverage_waivers.txt
# top_stats repeats top_impulse's kind of measurement forty times and is the slowest test
# by far; the others reach the goal without it.
# The companion blocks' tests join coverage at each block's release.
COV_SKIP    := top_stats $(BLOCK_TESTS)
COV_TESTS   := $(filter-out $(COV_SKIP),$(TESTS))
COV_FLAGS   := --coverage-line --coverage-user

.PHONY: coverage $(addprefix cov-run-,$(COV_TESTS))

# RTL waivers become Verilator coverage_off rules, so that the excluded lines are never
# instrumented; a checker waiver names a cover property by line or label and is applied by
# the summary. The rules file keeps its date unless its rules change, so that a checker
# waiver rebuilds nothing.
$(COV_DIR)/waivers.vlt: $(COV_WAIVERS)
	@mkdir -p $(COV_DIR)
	@echo '`verilator_config' > $@.tmp
	@sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $< | while read -r file lines reason; do \
	  [ -f "$$file" ] && [ -n "$$reason" ] \
	    && [[ "$$lines" =~ ^[0-9]+(-[0-9]+)?$$ || "$$file" == checkers/* ]] \
	    || { echo "coverage: bad waiver '$$file $$lines $$reason' (file, line or range, reason)"; exit 1; }; \
	  case "$$file" in rtl/*) echo "coverage_off -file \"$$file\" -lines $$lines" ;; esac; \
	done >> $@.tmp
	@if cmp -s $@.tmp $@; then rm $@.tmp; else mv $@.tmp $@; fi

# The tests' pre, post and argument paths are written for $(BUILD)/<test>/; the coverage
# run directory is one level deeper. The counters slow the simulation: twice the timeout.
cov_path = $(subst ../../,../../../,$(1))

# Tests of one bench with the same files and flags share one instrumented build: the first
# such test's.
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
cov_sig = $(subst $(cov_space),|,$(strip $($(1).top) $($(1).vflags) $($(1).files)))
cov_owner = $(firstword $(foreach u,$(COV_TESTS),$(if $(filter $(call cov_sig,$(1)),$(call cov_sig,$(u))),$(u))))
cov_exe = $(COV_DIR)/$(call cov_owner,$(1))/obj/V$($(1).top)

define COV_BUILD
$(call cov_exe,$(1)): $($(1).files) $(MODEL_FILES) $(wildcard tests/common/*.sv) \
    rtl/loran_delay_defs.vh $(COV_DIR)/waivers.vlt
	@mkdir -p $(COV_DIR)/$(1)
	verilator $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) $($(1).vflags) --top-module $($(1).top) \
	  $(COV_DIR)/waivers.vlt $(MODEL_FILES) $($(1).files) \
	  -Mdir $(COV_DIR)/$(1)/obj -o V$($(1).top) > $(COV_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/$(1)/build.log; exit 1; }
endef

define COV_RULES
cov-run-$(1): $(call cov_exe,$(1))
	@mkdir -p $(COV_DIR)/$(1)
	@rm -f $(COV_DIR)/$(1)/result $(COV_DIR)/$(1)/coverage.dat
	@cd $(COV_DIR)/$(1) && { \
	  ok=1; \
	  $(if $($(1).pre),( $(call cov_path,$($(1).pre)) ) > pre.log 2>&1 || { ok=0; echo "FAIL pre step" >> sim.log; };,) \
	  timeout $$$$(( 2 * $(or $($(1).timeout),600) )) ../$(call cov_owner,$(1))/obj/V$($(1).top) $(SIM_RUN_FLAGS) \
	    +verilator+seed+$(or $($(1).seed),1) +verilator+coverage+file+coverage.dat \
	    $(call cov_path,$($(1).args)) > sim.log 2>&1 \
	    || { [ $$$$? != 124 ] || echo "FAIL timed out" >> sim.log; ok=0; }; \
	  grep -q '^PASS' sim.log || ok=0; \
	  ! grep -q '^FAIL' sim.log || ok=0; \
	  [ -s coverage.dat ] || ok=0; \
	  $(if $($(1).post),( $(call cov_path,$($(1).post)) ) > post.log 2>&1 || ok=0;,) \
	  if [ $$$$ok = 1 ]; then echo PASS > result; else echo FAIL > result; fi; \
	  echo "coverage run: $$$$(cat result) $(1)"; \
	}
endef
$(foreach t,$(COV_TESTS),$(if $(filter $(t),$(call cov_owner,$(t))),$(eval $(call COV_BUILD,$(t)))))
$(foreach t,$(COV_TESTS),$(eval $(call COV_RULES,$(t))))

# Only the data of passing runs is merged; a failing run fails the target unless the test
# is a listed known issue. Coverage is of source lines: a point counts as hit when any
# instance of its module hits it, with any parameters, so each point's hierarchy is set to
# its module and a specialization's page (v_line/adc_if__L2) to the module's before the merge.
coverage: $(COV_DIR)/waivers.vlt
	@rm -f $(addsuffix /result,$(addprefix $(COV_DIR)/,$(COV_TESTS)))
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) \
	  $(addprefix cov-run-,$(COV_TESTS)) || true
	@fail=0; dats=; \
	for t in $(COV_TESTS); do \
	  if [ "$$(cat $(COV_DIR)/$$t/result 2>/dev/null)" = PASS ]; then \
	    perl -pe 's/(page\x02v_\w+\/)(\w+?)(__\w+)?(\x01.*\x01h\x02)[^\x27]*/$$1$$2$$4$$2/' \
	      $(COV_DIR)/$$t/coverage.dat \
	      > $(COV_DIR)/$$t/coverage_src.dat; \
	    dats="$$dats $(COV_DIR)/$$t/coverage_src.dat"; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	    echo "coverage: known-issue test $$t failed, its data is not merged"; \
	  else fail=1; echo "coverage: FAILED $$t: see $(COV_DIR)/$$t/"; fi; \
	done; \
	[ -n "$$dats" ] || { echo "coverage: no coverage data"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$dats && \
	rm -rf $(COV_DIR)/annotate && \
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log && \
	verilator_coverage --report hier $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt && \
	echo "coverage: left out: top_stats (the slowest; the goal is met without it) and the companion blocks' tests (they join at each block's release)" && \
	$(PYTHON) tests/coverage_summary.py $(COV_GOAL) $(COV_DIR)/report.txt \
	  $(COV_DIR)/merged.dat $(COV_WAIVERS) $(RTL_FILES) $(CHECKER_FILES) || fail=1; \
	echo "coverage: annotated sources in $(COV_DIR)/annotate"; \
	[ $$fail = 0 ]

# formal: SymbiYosys proofs of the key control properties (see formal/README.md).
# Included from the top Makefile, which defines BUILD and JOBS. Each proof runs in its own
# folder $(BUILD)/formal/<name>; only a proof that closes counts: a failed, unknown,
# erroring or timed-out proof fails its target and the summary.

# A companion block's formal/<block>/formal.mk adds its proofs, each with its .sby path:
#   FORMAL_PROOFS += qe_count   and   qe_count.sby := formal/quad_enc/qe_count.sby
FORMAL_PROOFS  := adc_if capbuf trig corr apb_regs meas_ctrl sync_fifo
include $(sort $(wildcard formal/*/formal.mk))
FORMAL_TIMEOUT ?= 300

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

define FORMAL_RULES
formal-$(1):
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$(1) $(BUILD)/formal/$(1).result
	@start=$$$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$(1) $(or $($(1).sby),formal/$(1).sby) \
	  > $(BUILD)/formal/$(1).log 2>&1; \
	rc=$$$$?; secs=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc = 0 ] && [ -f $(BUILD)/formal/$(1)/PASS ]; then \
	  echo PROVEN > $(BUILD)/formal/$(1).result; \
	  echo "PROVEN formal-$(1) ($$$${secs} s)"; \
	else \
	  echo FAILED > $(BUILD)/formal/$(1).result; \
	  grep -h -E 'failed assertion|DONE|ERROR' $(BUILD)/formal/$(1).log | tail -5; \
	  [ $$$$rc = 124 ] && echo "formal-$(1): timed out after $(FORMAL_TIMEOUT) s"; \
	  echo "FAILED formal-$(1): see $(BUILD)/formal/$(1).log"; exit 1; \
	fi
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULES,$(p))))

formal:
	@rm -f $(addsuffix .result,$(addprefix $(BUILD)/formal/,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) \
	  $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@proven=0; failed=0; \
	for p in $(FORMAL_PROOFS); do \
	  r=$$(cat $(BUILD)/formal/$$p.result 2>/dev/null || echo FAILED); \
	  if [ "$$r" = PROVEN ]; then proven=$$((proven+1)); else failed=$$((failed+1)); fi; \
	done; \
	echo "formal: $$proven proven, $$failed failed"; \
	[ $$failed = 0 ] && [ $$proven = $(words $(FORMAL_PROOFS)) ]

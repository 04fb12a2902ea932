# mutants: every mutant of tests/mutants/mutants.tsv planted in its own copy of the tree and
# run against its test, in parallel; `make mutant-ID` runs one. Fails on any error or on a
# survivor the table does not waive.
MUTANT_TABLE := tests/mutants/mutants.tsv
MUTANT_IDS   := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$1 }' $(MUTANT_TABLE))
MUTANT_DIR   := $(BUILD)/mutants

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@bash tests/mutants/run_mutant.sh $* $(MUTANT_DIR)

mutants:
	@mkdir -p $(MUTANT_DIR) && rm -f $(MUTANT_DIR)/*/result
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) $(addprefix mutant-,$(MUTANT_IDS)) || true
	@killed=0; survived=0; waived=0; equivalent=0; errors=0; \
	for id in $(MUTANT_IDS); do \
	  r=$$(cat $(MUTANT_DIR)/$$id/result 2>/dev/null || echo error); \
	  case $$r in \
	    killed) killed=$$((killed+1)) ;; \
	    equivalent) equivalent=$$((equivalent+1)) ;; \
	    survived) survived=$$((survived+1)); \
	      awk -F'\t' -v id=$$id '$$1 == id && $$8 ~ /^waived/ { found = 1 } END { exit !found }' \
	        $(MUTANT_TABLE) && waived=$$((waived+1)) ;; \
	    *) errors=$$((errors+1)) ;; \
	  esac; \
	done; \
	echo "mutants: $$equivalent proved equivalent by eqy"; \
	echo "mutants: $$killed killed, $$survived survived ($$waived waived), $$errors errors"; \
	[ $$errors = 0 ] && [ $$survived = $$waived ] && [ $$waived -le 2 ] && \
	  [ $$((killed+survived+equivalent+errors)) = $(words $(MUTANT_IDS)) ]

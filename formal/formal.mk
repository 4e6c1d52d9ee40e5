# Formal proofs, one SymbiYosys file each, run side by side

FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
# mutants waived as equivalent in dv/mutants/mutants.tsv, each proved again here
FORMAL_MUTANT_EQUIV := M17 M49
FORMAL_EQUIV_RESULTS := $(addprefix $(FORMAL_DIR)/mutant-,$(addsuffix .result,$(FORMAL_MUTANT_EQUIV)))

.PHONY: formal formal-force

# Run every proof and mutant equivalence side by side, then judge them all. A proof without a
# result failed to run.
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS) $(FORMAL_EQUIV_RESULTS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(JOBS) $(FORMAL_RESULTS) \
	  $(FORMAL_EQUIV_RESULTS) || echo "formal: a proof did not run"
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal: $$proof"; \
	  grep -a -E "DONE|failed assertion|summary: engine" $(FORMAL_DIR)/$$proof.log 2>/dev/null | sed 's/^/  /'; \
	  if [ "$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null)" != pass ]; then \
	    echo "formal: $$proof FAILED"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	for id in $(FORMAL_MUTANT_EQUIV); do \
	  cat $(FORMAL_DIR)/mutant-$$id.log 2>/dev/null; \
	  test "$$(cat $(FORMAL_DIR)/mutant-$$id.result 2>/dev/null)" = pass || failed=$$((failed + 1)); \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_PROOFS) $(FORMAL_MUTANT_EQUIV)) proofs failed"; \
	test $$failed -eq 0

# equivalence of one mutant with the product
mutant-equiv-%:
	@bash formal/mutant_equiv.sh $* $(FORMAL_DIR)/mutant-$*

formal-force:

$(FORMAL_DIR)/mutant-%.result: formal-force
	@echo "formal: mutant $* equivalence running"
	@if bash formal/mutant_equiv.sh $* $(FORMAL_DIR)/mutant-$* > $(FORMAL_DIR)/mutant-$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo fail > $@; \
	fi

$(FORMAL_DIR)/%.result: formal-force
	@echo "formal: $* running"
	@if (cd formal && sby -f --prefix $(FORMAL_DIR)/$* $*.sby > $(FORMAL_DIR)/$*.log 2>&1); then \
	  echo pass > $@; \
	else \
	  echo fail > $@; \
	fi

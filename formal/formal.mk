# Formal proofs, one SymbiYosys file each

FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal: $$proof"; \
	  if (cd formal && sby -f --prefix $(FORMAL_DIR)/$$proof $$proof.sby > $(FORMAL_DIR)/$$proof.log 2>&1); then \
	    grep -a -E "DONE|summary: engine" $(FORMAL_DIR)/$$proof.log | sed 's/^/  /'; \
	  else \
	    grep -a -E "DONE|failed assertion|summary: engine" $(FORMAL_DIR)/$$proof.log | sed 's/^/  /'; \
	    if python3 scripts/known_issues.py --has formal/$$proof; then \
	      echo "formal: $$proof FAILED (listed known issue)"; \
	    else \
	      failed=$$((failed + 1)); \
	    fi; \
	  fi; \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs failed"; \
	test $$failed -eq 0

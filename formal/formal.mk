# ============================================================================
# formal.mk : every SymbiYosys task, one line each
# ============================================================================

# A task that has not ended at the limit is stopped and fails
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS    ?= $(shell nproc)

.PHONY: formal

formal:
	$(PYTHON) formal/run.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) \
	  --jobs $(FORMAL_JOBS)

# ============================================================================
# model.mk : Murphi models of the deinterleaver DRAM protocol
# ============================================================================

BUILD  ?= build
PYTHON ?= python3

.PHONY: model

model:
	@command -v rumur >/dev/null || { echo "model: rumur not found" >&2; exit 1; }
	mkdir -p $(BUILD)/model
	$(PYTHON) model/check.py --build $(BUILD)/model

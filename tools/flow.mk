# ============================================================================
# flow.mk : simulator and synthesis-lint commands
# ============================================================================

POPPY        ?= poppy
GATESYN      ?= gatesyn
PYTHON       ?= python3
COCOTB_VPI   := $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_GPI   := $(shell cocotb-config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)

# One cocotb suite in the simulator: $(call sim_suite,NAME)
# The simulator exits 0 when a test fails, so dv/report.py reads results.xml.
define sim_suite
$(BUILD)/sim/$(1)/results.xml: $$(wildcard rtl/*/*.sv rtl/*/*.f $($(1)_DIR)/*) $$(wildcard dv/lib/*.py dv/model/*.py)
	@rm -rf $(BUILD)/sim/$(1) && mkdir -p $(BUILD)/sim/$(1)
	@echo "sim $(1)"
	@COCOTB_TEST_MODULES=$($(1)_MODULE) \
	COCOTB_TOPLEVEL=$($(1)_TOP) \
	COCOTB_RANDOM_SEED=$(or $($(1)_SEED),1) \
	COCOTB_RESULTS_FILE=$(BUILD)/sim/$(1)/results.xml \
	PYTHONPATH=$(CURDIR)/$($(1)_DIR):$(CURDIR)/dv \
	DLD_ROOT=$(CURDIR) DLD_BUILD=$(BUILD)/sim/$(1) \
	PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	GPI_USERS='$(COCOTB_GPI)' \
	timeout $(or $($(1)_TIMEOUT),600) \
	$(POPPY) sim -f $($(1)_FILES) $($(1)_OPTS) \
	  --top $($(1)_TOP) --seed $(or $($(1)_SEED),1) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) > $(BUILD)/sim/$(1)/sim.log 2>&1 || \
	  { echo "simulator exit for $(1), see $(BUILD)/sim/$(1)/sim.log"; tail -20 $(BUILD)/sim/$(1)/sim.log; }
endef

# Synthesis lint of one build: no latch, loop, undriven or multiply driven net
# $(call elab_build,FILELIST,DEFINES)
define elab_build
	$(GATESYN) lint --top dld_top --rules chip --no-latches $(2) -f $(1)
endef

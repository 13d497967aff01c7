# ============================================================================
# flow.mk : simulator and synthesis-lint commands
# ============================================================================

POPPY        ?= poppy
GATESYN      ?= gatesyn
PYTHON       ?= python3
COCOTB_VPI   := $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_GPI   := $(shell cocotb-config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
COCOTB_LIBS  := $(shell cocotb-config --lib-dir)
COMMA        := ,
VERILATE     ?= $(POPPY) verilate
VERILATE_ADD ?=
SIM_PLUSARGS ?=
# Wall, user and system seconds of a step, one line per command, appended
CPU_TIME      = /usr/bin/time -a -f '%e %U %S' -o
# Multiplies every suite's wall-clock limit, for a machine that is shared
SIM_TIMEOUT_SCALE ?= 1
VLT_INCLUDE   = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
COCOTB_MAIN  := $(shell cocotb-config --share)/lib/verilator/verilator.cpp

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
	$(CPU_TIME) $(BUILD)/sim/$(1)/time.txt timeout $$$$(( $(or $($(1)_TIMEOUT),600) * $(SIM_TIMEOUT_SCALE) )) \
	$(POPPY) sim -f $($(1)_FILES) $($(1)_OPTS) \
	  --top $($(1)_TOP) --seed $(or $($(1)_SEED),1) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) > $(BUILD)/sim/$(1)/sim.log 2>&1 || \
	  { echo "simulator exit for $(1), see $(BUILD)/sim/$(1)/sim.log"; tail -20 $(BUILD)/sim/$(1)/sim.log; }
endef

# ============================================================================
# Compiled simulation: poppy verilate with cocotb's Verilator harness
# ============================================================================
# One image per build of a testbench, shared by every suite that names it:
# $(call sim_image,IMAGE,FILES,TOP,PARAMETERS,PUBLIC,CLOCKS)
# PUBLIC is a Verilator configuration file that opens the ports to cocotb,
# and without it every signal is opened. CLOCKS is a C source of VPI clock
# drivers, built beside the image and started through GPI_USERS.
# Delays, concurrent assertions and a public string make poppy step down to
# its slower program form, which still runs them. The form is logged.
# VERILATE=verilator builds the same image in plain Verilator, for coverage.
define sim_image
$(BUILD)/sim/image/$(1)/Vtop: $$(wildcard rtl/*/*.sv rtl/*/*.f rtl/*.f dv/tb/*.sv dv/checkers/*.sv) $(2) $(5) $(6) $$(shell sed -n 's/^\(dv\/[^ ]*\.sv\)$$$$/\1/p' $(2))
	@rm -rf $(BUILD)/sim/image/$(1) && mkdir -p $(BUILD)/sim/image/$(1)
	@echo "build $(1)"
	@$(CPU_TIME) $(BUILD)/sim/image/$(1)/time.txt $(VERILATE) --cc --exe --vpi $(if $(5),$(5),--public-flat-rw) $(VERILATE_ADD) \
	  $(if $(6),,--timing) --assert --prefix Vtop -o Vtop --top-module $(3) $(4) \
	  --timescale 1ns/1ps -Wno-fatal -Mdir $(BUILD)/sim/image/$(1) -f $(2) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
	  $(COCOTB_MAIN) > $(BUILD)/sim/image/$(1)/build.log 2>&1 && \
	$(CPU_TIME) $(BUILD)/sim/image/$(1)/time.txt $(MAKE) -s -C $(BUILD)/sim/image/$(1) -f Vtop.mk >> $(BUILD)/sim/image/$(1)/build.log 2>&1 && \
	$(if $(6),$(CC) -O2 -fPIC -shared -I$(BUILD)/sim/image/$(1)/pvroot/include/vltstd -I$(VLT_INCLUDE) \
	  -o $(BUILD)/sim/image/$(1)/clocks.so $(6) >> $(BUILD)/sim/image/$(1)/build.log 2>&1 &&) \
	{ grep -h "stepped down" $(BUILD)/sim/image/$(1)/build.log || true; } || \
	  { echo "build of $(1) failed, see $(BUILD)/sim/image/$(1)/build.log"; \
	    tail -20 $(BUILD)/sim/image/$(1)/build.log; exit 1; }
$(1)_CLOCKS := $(if $(6),;$(abspath $(BUILD))/sim/image/$(1)/clocks.so$(COMMA)$(basename $(notdir $(6)))_entry)
endef

# One cocotb suite on its compiled image: $(call sim_compiled,NAME)
# The plusargs of NAME_OPTS go to the run, and NAME_FILTER picks the tests of
# a module that the suite runs. An image stops at its first $error unless the
# error limit is raised, and the later tests of the suite would then be lost,
# so the limit is set as high as the interpreted mode's, which has none. The image exits 0 when a cocotb test fails,
# and a failed build leaves no results file, so dv/report.py judges every
# suite from its results and log.
define sim_compiled
$(BUILD)/sim/$(1)/results.xml: $(BUILD)/sim/image/$($(1)_IMAGE)/Vtop $$(wildcard $($(1)_DIR)/*.py) $$(wildcard dv/lib/*.py dv/model/*.py)
	@rm -rf $(BUILD)/sim/$(1) && mkdir -p $(BUILD)/sim/$(1)
	@echo "sim $(1)"
	@COCOTB_TEST_MODULES=$($(1)_MODULE) \
	COCOTB_TOPLEVEL=$($(1)_TOP) \
	$(if $($(1)_FILTER),COCOTB_TEST_FILTER='$($(1)_FILTER)') \
	COCOTB_RANDOM_SEED=$(or $($(1)_SEED),1) \
	COCOTB_RESULTS_FILE=$(BUILD)/sim/$(1)/results.xml \
	PYTHONPATH=$(CURDIR)/$($(1)_DIR):$(CURDIR)/dv \
	DLD_ROOT=$(CURDIR) DLD_BUILD=$(BUILD)/sim/$(1) \
	PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	GPI_USERS='$(COCOTB_GPI)$($($(1)_IMAGE)_CLOCKS)' \
	$(CPU_TIME) $(BUILD)/sim/$(1)/time.txt timeout $$$$(( $(or $($(1)_TIMEOUT),600) * $(SIM_TIMEOUT_SCALE) )) \
	$(BUILD)/sim/image/$($(1)_IMAGE)/Vtop $(filter +%,$($(1)_OPTS)) \
	  +verilator+seed+$(or $($(1)_SEED),1) +verilator+error+limit+10000 $(SIM_PLUSARGS) \
	  > $(BUILD)/sim/$(1)/sim.log 2>&1 || \
	  { echo "simulator exit for $(1), see $(BUILD)/sim/$(1)/sim.log"; tail -20 $(BUILD)/sim/$(1)/sim.log; }
endef

# Synthesis lint of one build: no latch, loop, undriven or multiply driven net
# $(call elab_build,FILELIST,DEFINES)
define elab_build
	$(GATESYN) lint --top dld_top --rules chip --no-latches $(2) -f $(1)
endef

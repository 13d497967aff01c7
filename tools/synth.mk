# ============================================================================
# synth.mk : gatesyn runs of both builds and their summary
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
SYNTH_GOAL    := $(.DEFAULT_GOAL)

BUILD         ?= build
GATESYN       ?= gatesyn
PYTHON        ?= python3
SYNTH_BUILDS  := large small
SYNTH_DIR      = $(BUILD)/synth
SYNTH_SDC     := syn/dld_top.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_TIMEOUT ?= 1200
SYNTH_INPUTS   = $(wildcard rtl/*/*.sv rtl/*/*.f rtl/*.f) $(SYNTH_SDC) \
                 tools/synth.tcl

.PHONY: synth

synth: $(SYNTH_DIR)/summary.txt

# One build: $(SYNTH_DIR)/NAME/synth.log and dld_top.v, and the elaborated
# RTL (rtl.json) that gives the words and width of each RAM wrapper
# A nonzero exit, a time-out included, leaves no log and no summary, so that
# make stops and no stale figure is read.
define synth_build
$(SYNTH_DIR)/$(1)/synth.log: $(SYNTH_INPUTS)
	@rm -rf $(SYNTH_DIR)/$(1) $(SYNTH_DIR)/summary.txt && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@timeout $(SYNTH_TIMEOUT) $(GATESYN) \
	  --run-record $(SYNTH_DIR)/$(1)/run.json \
	  tools/synth.tcl rtl/dld_$(1).f $(SYNTH_SDC) \
	  $(SYNTH_DIR)/$(1)/dld_top.v $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/$(1)/synth.log.part 2>&1 || \
	  { echo "synthesis of $(1) failed, see $(SYNTH_DIR)/$(1)/synth.log.part"; \
	    tail -20 $(SYNTH_DIR)/$(1)/synth.log.part; exit 1; }
	@slang --quiet --top dld_top -f rtl/dld_$(1).f --ast-json $(SYNTH_DIR)/$(1)/rtl.json || \
	  { echo "elaboration of $(1) for the memory table failed"; exit 1; }
	@mv $(SYNTH_DIR)/$(1)/synth.log.part $(SYNTH_DIR)/$(1)/synth.log
endef

$(foreach b,$(SYNTH_BUILDS),$(eval $(call synth_build,$(b))))

# Each unit is checked against the area budget table of the synthesis document
SYNTH_BUDGET  := doc/synthesis.rst

$(SYNTH_DIR)/summary.txt: $(foreach b,$(SYNTH_BUILDS),$(SYNTH_DIR)/$(b)/synth.log) \
                          tools/synth_summary.py $(SYNTH_BUDGET)
	$(PYTHON) tools/synth_summary.py --dir $(SYNTH_DIR) \
	  --lef-dir $(FLOW_HOME)/platforms/asap7/lef --halo 2 \
	  --budget $(SYNTH_BUDGET) --out $@ $(SYNTH_BUILDS)

# One unit synthesized alone from the large build's RTL, with the port
# budgets of make pnr-budgets (tools/pnr.mk) and the parameters that dld_top
# gives it: $(call unit_synth,NAME,DIR,STAGES) writes DIR/dld_NAME.v and
# DIR/synth.log, and with STAGES set the inner stages into DIR/stages. A
# constraint that gatesyn could not run (SDC-002) fails the recipe.
define unit_synth
	@rm -rf $(2) && mkdir -p $(2)
	@echo "synth dld_$(1)"
	@UNIT_BUDGET_SDC=$(abspath $(BUILD))/pnr/budgets/dld_$(1).sdc \
	  SYNTH_PARAMETERS="$(PNR_PARAMS_$(1))" \
	  $(if $(3),SYNTH_STAGES=$(abspath $(2))/stages) \
	  timeout $(SYNTH_TIMEOUT) $(GATESYN) --run-record $(2)/run.json \
	  tools/synth.tcl $(LARGE_F) syn/dld_unit.sdc \
	  $(2)/dld_$(1).v $(SYNTH_THREADS) dld_$(1) > $(2)/synth.log 2>&1 || \
	  { echo "synthesis of dld_$(1) failed, see $(2)/synth.log"; \
	    tail -20 $(2)/synth.log; exit 1; }
	@if grep '\[SDC-002\] [^ ]*\.sdc:' $(2)/synth.log; then \
	  echo "constraints of dld_$(1) not read whole"; exit 1; fi
endef

# One unit of the large build, for a quick look at its timing:
# make synth-unit SYNTH_UNIT=xform (top dld_xform, BUILD/synth/unit_xform)
SYNTH_UNIT      ?= xform
SYNTH_UNIT_DIR   = $(SYNTH_DIR)/unit_$(SYNTH_UNIT)

.PHONY: synth-unit

synth-unit: $(BUILD)/pnr/budgets/stamp
	$(call unit_synth,$(SYNTH_UNIT),$(SYNTH_UNIT_DIR),)
	@sed -n '/^#### section results/,/^#### section area/p' $(SYNTH_UNIT_DIR)/synth.log
	@sed -n '/^#### section endpoints/,/^#### section end$$/p' $(SYNTH_UNIT_DIR)/synth.log | head -40

.DEFAULT_GOAL := $(SYNTH_GOAL)

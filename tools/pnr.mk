# ============================================================================
# pnr.mk : laypnr runs of each unit and their summary
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
PNR_GOAL      := $(.DEFAULT_GOAL)

LAYPNR        ?= $(shell which laypnr)
PNR_DIR       := $(CURDIR)/pnr
PNR_BUILD      = $(BUILD)/pnr
PNR_NETLIST    = $(SYNTH_DIR)/large/dld_top.v
PNR_CORES     ?= 2
PNR_TIMEOUT   ?= 5400
PNR_EQ        ?= 1
EQ_BUILD      ?= $(BUILD)/eq

# Every unit, the longest layouts first, so that make -j starts them early
PNR_ALL_UNITS := acq xform ldpc frontend demap chest outer eq tdi hdrrm ctrl fring fdi
PNR_UNITS     ?= $(PNR_ALL_UNITS)

# Stages past the unit netlist, up to the final report and netlist. The GDS
# merge is left out.
PNR_TARGETS    = $(PNR_RESULTS)/6_final.v $(PNR_LOGS)/6_report.log

.PHONY: pnr

pnr: $(PNR_BUILD)/summary.txt

# One unit: $(PNR_BUILD)/NAME/unit.v cut from the large build's netlist, then
# the stock flow from floorplan to final report in $(PNR_BUILD)/NAME. The
# flow's own synthesis stage is skipped by handing make the netlist and SDC
# as files that are up to date (-o). The exit code and the run time go into
# status and runtime, and the peak memory of its largest process into peak_kb,
# so that one unit's failure leaves the others running
# and the summary reports it. The stock flow's stages are not safe to run in
# parallel, so it runs with -j1 whatever make -j the units get.
# The hook of the flow's first stage gives the virtual clocks of the port
# delays the latency of the unit's clock tree at every later step. The
# setting is kept in the database, and the flow variable alone was not seen
# to take effect through the stock flow.
# Register-file LEF views with the M4 obstruction over the whole macro, as
# pnr/config.mk explains, written from the platform's own
PNR_LEF_DIR    = $(abspath $(PNR_BUILD))/lef
PNR_REGFILES  := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

$(PNR_BUILD)/lef/stamp: pnr/macro_lef.py
	$(PYTHON) pnr/macro_lef.py --lef-dir $(FLOW_HOME)/platforms/asap7/lef \
	  --out-dir $(PNR_BUILD)/lef $(PNR_REGFILES)
	@touch $@

define pnr_unit
$(PNR_BUILD)/$(1)/unit.v: $(SYNTH_DIR)/large/synth.log pnr/unit_netlist.py
	@mkdir -p $(PNR_BUILD)/$(1)
	$(PYTHON) pnr/unit_netlist.py --netlist $(PNR_NETLIST) --top dld_$(1) --out $$@

$(PNR_BUILD)/$(1)/status: PNR_RESULTS = $(abspath $(PNR_BUILD))/$(1)/results/asap7/$(1)/base
$(PNR_BUILD)/$(1)/status: PNR_LOGS = $(abspath $(PNR_BUILD))/$(1)/logs/asap7/$(1)/base
$(PNR_BUILD)/$(1)/status: $(PNR_BUILD)/$(1)/unit.v $(PNR_BUILD)/lef/stamp pnr/config.mk pnr/unit.sdc pnr/figures.tcl tools/pnr_hook.tcl
	@rm -rf $(PNR_BUILD)/$(1)/results $(PNR_BUILD)/$(1)/logs \
	  $(PNR_BUILD)/$(1)/reports $(PNR_BUILD)/$(1)/objects $$@
	@mkdir -p $$(PNR_RESULTS)
	@cp $(PNR_BUILD)/$(1)/unit.v $$(PNR_RESULTS)/1_2_yosys.v
	@cp pnr/unit.sdc $$(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(1)"
	@start=$$$$(date +%s); \
	cd $(PNR_BUILD)/$(1) && /usr/bin/time -f '%M' -o peak_kb \
	  timeout $(PNR_TIMEOUT) $(MAKE) -j1 --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_DIR)/config.mk \
	  PNR_UNIT=$(1) PNR_DIR=$(PNR_DIR) PNR_LEF_DIR=$(PNR_LEF_DIR) \
	  PNR_NETLIST=$$(PNR_RESULTS)/1_2_yosys.v \
	  WORK_HOME=$(abspath $(PNR_BUILD))/$(1) OPENROAD_EXE=$(LAYPNR) \
	  NUM_CORES=$(PNR_CORES) POST_SYNTH_TCL=$(CURDIR)/tools/pnr_hook.tcl \
	  -o $$(PNR_RESULTS)/1_2_yosys.v -o $$(PNR_RESULTS)/1_2_yosys.sdc \
	  $$(PNR_TARGETS) > flow.log 2>&1; \
	status=$$$$?; cd $(CURDIR); \
	echo $$$$(( $$$$(date +%s) - start )) > $(PNR_BUILD)/$(1)/runtime; \
	echo $$$$status > $$@; \
	if [ $$$$status -ne 0 ]; then echo "pnr $(1) failed with $$$$status, see $(PNR_BUILD)/$(1)/flow.log"; fi
endef

$(foreach u,$(PNR_UNITS),$(eval $(call pnr_unit,$(u))))

# One table over every unit, with the result of each unit's proof against
# its RTL unless PNR_EQ=0. Each proof is listed right behind its layout, so
# that make -j starts it as soon as a job slot frees after that layout.
PNR_SUMMARY_INPUTS = $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/status \
                       $(if $(filter 1,$(PNR_EQ)),$(EQ_BUILD)/$(u)/status))

$(PNR_BUILD)/summary.txt: $(PNR_SUMMARY_INPUTS) pnr/summary.py
	$(PYTHON) pnr/summary.py --build $(PNR_BUILD) --out $@ \
	  $(if $(filter 1,$(PNR_EQ)),--eq-build $(EQ_BUILD)) \
	  --units $(PNR_ALL_UNITS) --run $(PNR_UNITS)

.DEFAULT_GOAL := $(PNR_GOAL)

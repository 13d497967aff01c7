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

# One unit: the stock flow from floorplan to final report in
# $(PNR_BUILD)/NAME, on the unit's own netlist. The flow's own synthesis
# stage is skipped by handing make the netlist and SDC as files that are up
# to date (-o). The exit code and the run time go into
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

# Port budgets of every unit from the timing of the large build's netlist
# with dld_top.sdc at the slow corner (pnr/budgets.tcl), one SDC fragment per
# unit that pnr/unit.sdc and syn/dld_unit.sdc read through UNIT_BUDGET_SDC
PNR_BUDGETS    = $(PNR_BUILD)/budgets
PNR_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_SS_LIBS    = $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS = $(foreach m,fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                   fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 \
                   fakeram7_64x25 fakeram7_64x28 $(PNR_REGFILES),$(PNR_LIB_DIR)/$(m).lib)

.PHONY: pnr-budgets

pnr-budgets: $(PNR_BUDGETS)/stamp

$(PNR_BUDGETS)/stamp: $(SYNTH_DIR)/large/synth.log pnr/budgets.tcl $(SYNTH_SDC)
	@rm -rf $(PNR_BUDGETS) && mkdir -p $(PNR_BUDGETS)
	@echo "pnr budgets"
	@BUDGET_LIBS="$(PNR_SS_LIBS) $(PNR_MACRO_LIBS)" BUDGET_NETLIST=$(PNR_NETLIST) \
	  BUDGET_SDC=$(SYNTH_SDC) BUDGET_OUT=$(PNR_BUDGETS) BUDGET_UNITS="$(PNR_ALL_UNITS)" \
	  $(LAYPNR) -exit pnr/budgets.tcl > $(PNR_BUDGETS)/budgets.log 2>&1 || \
	  { echo "port budgets failed, see $(PNR_BUDGETS)/budgets.log"; tail -5 $(PNR_BUDGETS)/budgets.log; exit 1; }
	@if grep -q '^\[ERROR' $(PNR_BUDGETS)/budgets.log; then \
	  echo "port budgets failed, see $(PNR_BUDGETS)/budgets.log"; exit 1; fi
	@for u in $(PNR_ALL_UNITS); do test -s $(PNR_BUDGETS)/dld_$$u.sdc || \
	  { echo "no port budget of $$u"; exit 1; }; done
	@touch $@

# Parameters that dld_top gives a unit in the large build, for its own
# synthesis and the reference of its proof
UNIT_LDPC_LANES := $(patsubst +define+DLD_LDPC_LANES=%,%,$(filter +define+DLD_LDPC_LANES=%,$(file < $(LARGE_F))))
PNR_PARAMS_ldpc := LANES=$(UNIT_LDPC_LANES)

# One unit synthesized alone into $(PNR_BUILD)/NAME/unit.v (unit_synth in
# tools/synth.mk). Its inner stages stay in synth/stages, where the unit's
# proof takes them as hints.
define pnr_unit
$(PNR_BUILD)/$(1)/unit.v: $(PNR_BUDGETS)/stamp $(SYNTH_INPUTS) syn/dld_unit.sdc
	@rm -f $$@
$(call unit_synth,$(1),$(PNR_BUILD)/$(1)/synth,1)
	@test -s $(PNR_BUILD)/$(1)/synth/stages/ladder.txt || \
	  { echo "synthesis of dld_$(1) wrote no stages"; exit 1; }
	@cp $(PNR_BUILD)/$(1)/synth/dld_$(1).v $$@

$(PNR_BUILD)/$(1)/status: PNR_RESULTS = $(abspath $(PNR_BUILD))/$(1)/results/asap7/$(1)/base
$(PNR_BUILD)/$(1)/status: PNR_LOGS = $(abspath $(PNR_BUILD))/$(1)/logs/asap7/$(1)/base
$(PNR_BUILD)/$(1)/status: $(PNR_BUILD)/$(1)/unit.v $(PNR_BUILD)/lef/stamp $(PNR_BUDGETS)/stamp pnr/config.mk pnr/unit.sdc pnr/figures.tcl tools/pnr_hook.tcl
	@rm -rf $(PNR_BUILD)/$(1)/results $(PNR_BUILD)/$(1)/logs \
	  $(PNR_BUILD)/$(1)/reports $(PNR_BUILD)/$(1)/objects $$@
	@mkdir -p $$(PNR_RESULTS)
	@cp $(PNR_BUILD)/$(1)/unit.v $$(PNR_RESULTS)/1_2_yosys.v
	@cp pnr/unit.sdc $$(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(1)"
	@start=$$$$(date +%s); \
	cd $(PNR_BUILD)/$(1) && UNIT_BUDGET_SDC=$(abspath $(PNR_BUDGETS))/dld_$(1).sdc \
	  /usr/bin/time -f '%M' -o peak_kb \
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

# ============================================================================
# pnr-top: dld_top timed from the routed units
# ============================================================================
# The glue of dld_top from the large build's netlist and the routed netlist
# of every unit (6_final.v), with each unit's extracted parasitics
# (6_final.spef) read on its instance, timed by laypnr with dld_top.sdc
# (pnr/top.tcl), one run per corner. Run after make pnr. A unit without its routed
# netlist or parasitics fails the target before timing.
PNR_TOP        = $(PNR_BUILD)/top
PNR_FF_LIBS    = $(subst _SS_,_FF_,$(PNR_SS_LIBS))
PNR_UNIT_FINAL = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final

.PHONY: pnr-top

pnr-top:
	@rm -rf $(PNR_TOP) && mkdir -p $(PNR_TOP)
	@for u in $(PNR_ALL_UNITS); do for f in v spef; do \
	  test -s $(PNR_BUILD)/$$u/results/asap7/$$u/base/6_final.$$f || \
	  { echo "pnr-top: $$u has no 6_final.$$f"; exit 1; }; done; done
	@$(PYTHON) pnr/unit_netlist.py --netlist $(PNR_NETLIST) --top dld_top \
	  --out $(PNR_TOP)/dld_top.v \
	  --replace $(foreach u,$(PNR_ALL_UNITS),$(call PNR_UNIT_FINAL,$(u)).v) > $(PNR_TOP)/netlist.log
	@for corner in WC BC; do \
	  echo "pnr-top $$corner"; \
	  if [ $$corner = WC ]; then libs="$(PNR_SS_LIBS) $(PNR_MACRO_LIBS)"; \
	  else libs="$(PNR_FF_LIBS) $(PNR_MACRO_LIBS)"; fi; \
	  TOP_CORNER=$$corner TOP_LIBS="$$libs" \
	  TOP_NETLIST=$(PNR_TOP)/dld_top.v TOP_SDC=$(SYNTH_SDC) TOP_OUT=$(PNR_TOP) \
	  TOP_SPEFS="$(foreach u,$(PNR_ALL_UNITS),u_$(u) $(call PNR_UNIT_FINAL,$(u)).spef)" \
	  /usr/bin/time -f '%e s %M kB' -o $(PNR_TOP)/time_$$corner.txt \
	  $(LAYPNR) -exit pnr/top.tcl > $(PNR_TOP)/top_$$corner.log 2>&1 || \
	  { echo "timing of dld_top failed, see $(PNR_TOP)/top_$$corner.log"; tail -5 $(PNR_TOP)/top_$$corner.log; exit 1; }; \
	  if grep -q '^\[ERROR' $(PNR_TOP)/top_$$corner.log; then \
	    echo "timing of dld_top failed, see $(PNR_TOP)/top_$$corner.log"; exit 1; fi; \
	  done
	$(PYTHON) pnr/top_summary.py --dir $(PNR_TOP) --out $(PNR_TOP)/summary.txt

.DEFAULT_GOAL := $(PNR_GOAL)

# ============================================================================
# eq.mk : eqcheck of the routed units and of the synthesized netlist
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
EQ_GOAL       := $(.DEFAULT_GOAL)

EQ_BUILD       = $(BUILD)/eq
EQ_TIMEOUT    ?= 3600
EQ_THREADS    ?= 4
EQ_RESET_CYCLES ?= 4
EQ_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_MACROS      = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
                 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
EQ_LIBS        = $(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
EQ_MACRO_LIBS  = $(foreach m,$(EQ_MACROS),$(EQ_LIB_DIR)/$(m).lib)

.PHONY: pnr-eq synth-eq

# ============================================================================
# Routed units against their synthesized modules
# ============================================================================
# The synthesizer adds ports to the unit modules and moves logic across
# their boundaries, so a unit netlist is no stand-alone copy of its RTL. Each
# routed unit is therefore proved equal to its module in the synthesized
# netlist, register by register (--paired), and synth-eq proves that netlist
# equal to the RTL. eqcheck wants its inputs one folder below the folder it
# runs in, and only exit 0 passes. A unit without a routed netlist fails.
$(EQ_BUILD)/%/result: $(PNR_BUILD)/%/status
	@rm -rf $(EQ_BUILD)/$* && mkdir -p $(EQ_BUILD)/$*/in
	@if [ ! -s $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v ]; then \
	  echo "eq $*: no routed netlist" | tee $@; \
	else \
	  cp $(PNR_BUILD)/$*/unit.v $(EQ_BUILD)/$*/in/synth.v; \
	  cp $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v $(EQ_BUILD)/$*/in/routed.v; \
	  start=$$(date +%s); \
	  ( cd $(EQ_BUILD)/$* && timeout $$(( $(EQ_TIMEOUT) + 300 )) eqcheck in/synth.v in/routed.v \
	    --top dld_$* $(foreach l,$(EQ_LIBS) $(EQ_MACRO_LIBS),--lib $(l)) \
	    --clock clk $(if $(filter frontend,$*),--clock adc_clk) --paired \
	    --threads $(EQ_THREADS) --wall $(EQ_TIMEOUT) > eq.log 2>&1 ); \
	  status=$$?; \
	  echo "eq $*: exit $$status, $$(( $$(date +%s) - start )) s, $$(grep -m 1 -E 'EQUIVALENT|NOT |Verdict' $(EQ_BUILD)/$*/eq.log)" | tee $@; \
	fi

pnr-eq: $(foreach u,$(PNR_UNITS),$(EQ_BUILD)/$(u)/result)
	@! grep -L "exit 0," $^ | grep .

# ============================================================================
# Synthesized netlist of the large build against the RTL
# ============================================================================
# gatesyn ref writes the RTL of dld_top as the reference, with the macros as
# boxes. The two clocks need control_rule off, so glitches and crossings are
# not checked. Both resets are named and held low at the start, because
# without them the netlist may power up in a state that the RTL lacks and
# the search finds no relation between the registers.
synth-eq: $(SYNTH_DIR)/large/synth.log
	@rm -rf $(EQ_BUILD)/top && mkdir -p $(EQ_BUILD)/top/in
	@echo "eq dld_top"
	$(GATESYN) ref --top dld_top $(foreach m,$(EQ_MACROS),--blackbox $(m)) \
	  -o $(EQ_BUILD)/top/in/ref.v --findings $(EQ_BUILD)/top/findings.txt -f $(LARGE_F) \
	  > $(EQ_BUILD)/top/ref.log 2>&1 || { tail -20 $(EQ_BUILD)/top/ref.log; exit 1; }
	@cp $(SYNTH_DIR)/large/dld_top.v $(EQ_BUILD)/top/in/net.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'dld_top'"; \
	  echo "verilog_design2_top: 'dld_top'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(COMMA) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk', 'adc_clk']"; \
	  echo "reset: {rst_n: 0, adc_rst_n: 0}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "control_rule: off"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	  echo "report_json: 'report.json'"; } > $(EQ_BUILD)/top/job.yaml
	@start=$$(date +%s); \
	cd $(EQ_BUILD)/top && timeout $$(( $(EQ_TIMEOUT) + 300 )) eqcheck --config job.yaml > eq.log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$status" | tee -a eq.log; \
	grep -m 3 -E "Verdict|EQUIVALENT" eq.log; \
	exit $$status

.DEFAULT_GOAL := $(EQ_GOAL)

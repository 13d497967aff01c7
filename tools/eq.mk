# ============================================================================
# eq.mk : eqcheck of the routed units and of the synthesized netlist
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
EQ_GOAL       := $(.DEFAULT_GOAL)

EQ_BUILD      ?= $(BUILD)/eq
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
# Routed units against their RTL
# ============================================================================
# Each unit is synthesized alone for its layout, so each routed unit
# (6_final.v) is proved against the RTL of its unit alone, elaborated with
# the parameters that dld_top gives it in the large build, with the inner
# stages of its synthesis as hints. The SRAM macros are boxes compared at
# their pins, read from their Liberty models on both sides, and flop RAMs
# stay in the proof. Registers are matched freely (mode replace) after the
# unit's resets are held low for EQ_RESET_CYCLES. The front end has two
# clocks, so its control rule is off and its crossings are not checked.
# eqcheck wants its inputs one folder below the folder it runs in, and only
# exit 0 passes.
# Where the findings on the reference name an x (a read past the end of an
# array, an x default), the netlist may take any value there (golden_x
# dont_care), since synthesis was free to choose one. The summary names the
# units proved so. Under golden_x free the frame ring found no answer in
# 600 s.
EQ_CLOCKS       = $(if $(filter frontend,$(1)),'clk'$(COMMA) 'adc_clk','clk')
EQ_RESETS       = $(if $(filter frontend,$(1)),rst_n: 0$(COMMA) adc_rst_n: 0,rst_n: 0)
EQ_UNIT_TIMEOUT ?= 1800
EQ_UNIT_THREADS ?= 2

# Reference of one unit and the checker's findings on it, kept between runs
.PRECIOUS: $(EQ_BUILD)/%/in/ref.v
$(EQ_BUILD)/%/in/ref.v: $(SYNTH_DIR)/large/synth.log
	@rm -rf $(EQ_BUILD)/$* && mkdir -p $(EQ_BUILD)/$*/in
	@$(GATESYN) ref --top dld_$* $(addprefix -G ,$(PNR_PARAMS_$*)) $(foreach m,$(EQ_MACROS),--blackbox $(m)) \
	  -o $@ --findings $(EQ_BUILD)/$*/findings.txt -f $(LARGE_F) \
	  > $(EQ_BUILD)/$*/ref.log 2>&1 || { echo "eq $*: reference failed"; tail -20 $(EQ_BUILD)/$*/ref.log; exit 1; }

# One proof: status holds the exit code, runtime and peak_kb the wall time
# and peak memory. A unit without a routed netlist gets status 'none'.
$(EQ_BUILD)/%/status: $(PNR_BUILD)/%/status $(EQ_BUILD)/%/in/ref.v
	@rm -f $@ $(EQ_BUILD)/$*/in/net.v $(EQ_BUILD)/$*/eq.log $(EQ_BUILD)/$*/report.json
	@if [ ! -s $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v ]; then \
	  echo "eq $*: no routed netlist"; echo none > $@; exit 0; fi; \
	cp $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v $(EQ_BUILD)/$*/in/net.v; \
	rm -rf $(EQ_BUILD)/$*/in/stages; \
	cp -r $(PNR_BUILD)/$*/synth/stages $(EQ_BUILD)/$*/in/stages || \
	  { echo "eq $*: no stages of the unit's synthesis"; echo no-stages > $@; exit 0; }; \
	xrule=free; \
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_BUILD)/$*/findings.txt; then xrule=dont_care; fi; \
	echo $$xrule > $(EQ_BUILD)/$*/golden_x; \
	{ echo "input_paths:"; \
	  echo "  - 'in/ref.v'"; \
	  echo "  - 'in/net.v'"; \
	  echo "verilog_design1_top: 'dld_$*'"; \
	  echo "verilog_design2_top: 'dld_$*'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(COMMA) ,$(foreach l,$(EQ_LIBS) $(EQ_MACRO_LIBS),'$(l)'))]"; \
	  echo "hints: ['in/stages']"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$xrule"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(call EQ_CLOCKS,$*)]"; \
	  echo "reset: {$(call EQ_RESETS,$*)}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  $(if $(filter frontend,$*),echo "control_rule: off";) \
	  echo "threads: $(EQ_UNIT_THREADS)"; \
	  echo "budget_wall_s: $(EQ_UNIT_TIMEOUT)"; \
	  echo "report_json: 'report.json'"; } > $(EQ_BUILD)/$*/job.yaml; \
	echo "eq $*"; \
	start=$$(date +%s); \
	cd $(EQ_BUILD)/$* && /usr/bin/time -f '%M' -o peak_kb \
	  timeout $$(( $(EQ_UNIT_TIMEOUT) + 300 )) eqcheck --config job.yaml > eq.log 2>&1; \
	status=$$?; cd $(CURDIR); \
	echo $$(( $$(date +%s) - start )) > $(EQ_BUILD)/$*/runtime; \
	grep -m 1 "Verdict" $(EQ_BUILD)/$*/eq.log > $(EQ_BUILD)/$*/verdict; \
	echo $$status > $@; \
	if [ $$status -ne 0 ]; then echo "eq $* failed with $$status, see $(EQ_BUILD)/$*/eq.log"; fi

# The proofs alone, one line each
pnr-eq: $(foreach u,$(PNR_UNITS),$(EQ_BUILD)/$(u)/status)
	@fail=0; for u in $(PNR_UNITS); do \
	  echo "$$u: exit $$(cat $(EQ_BUILD)/$$u/status), $$(cat $(EQ_BUILD)/$$u/runtime 2>/dev/null) s"; \
	  [ "$$(cat $(EQ_BUILD)/$$u/status)" = 0 ] || fail=1; done; exit $$fail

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

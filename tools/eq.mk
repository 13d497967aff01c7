# ============================================================================
# eq.mk : eqcheck of the routed units inside dld_top against the RTL
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
EQ_GOAL       := $(.DEFAULT_GOAL)

EQ_BUILD       = $(BUILD)/eq/top
EQ_TIMEOUT    ?= 3600
EQ_THREADS    ?= 4
EQ_GOLDEN_X   ?= free
EQ_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS        = $(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
EQ_MACROS      = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
                 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
EQ_ROUTED      = $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/results/asap7/$(u)/base/6_final.v)

.PHONY: pnr-eq

# The synthesizer moves logic across the unit boundaries and adds ports to
# the unit modules, so a unit netlist is no stand-alone copy of its RTL. The
# routed units therefore take the place of their synthesized modules in the
# netlist of dld_top, and the whole is proved against the RTL of dld_top.
# A unit whose run left no routed netlist stops the target. eqcheck wants
# its inputs one folder below the folder it runs in, and only exit 0 passes.
pnr-eq: $(SYNTH_DIR)/large/synth.log $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/status)
	@rm -rf $(EQ_BUILD) && mkdir -p $(EQ_BUILD)/in
	@echo "eq dld_top with $(PNR_UNITS) routed"
	$(GATESYN) ref --top dld_top $(foreach m,$(EQ_MACROS),--blackbox $(m)) \
	  -o $(EQ_BUILD)/in/ref.v --findings $(EQ_BUILD)/findings.txt -f $(LARGE_F) \
	  > $(EQ_BUILD)/ref.log 2>&1 || { tail -20 $(EQ_BUILD)/ref.log; exit 1; }
	$(PYTHON) pnr/unit_netlist.py --netlist $(PNR_NETLIST) --top dld_top \
	  --out $(EQ_BUILD)/in/net.v --replace $(EQ_ROUTED)
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'dld_top'"; \
	  echo "verilog_design2_top: 'dld_top'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(COMMA) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk', 'adc_clk']"; \
	  echo "control_rule: off"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	  echo "report_json: 'report.json'"; } > $(EQ_BUILD)/job.yaml
	@start=$$(date +%s); \
	cd $(EQ_BUILD) && timeout $$(( $(EQ_TIMEOUT) + 300 )) eqcheck --config job.yaml > eq.log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$status" | tee -a eq.log; \
	grep -m 3 "Verdict" eq.log; \
	exit $$status

.DEFAULT_GOAL := $(EQ_GOAL)

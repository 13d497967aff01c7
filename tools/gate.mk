# ============================================================================
# gate.mk : Poppy runs of the synthesized netlist
# ============================================================================

# Included ahead of the Makefile's own rules, so the default goal is put back
# at the end and stays that of the Makefile.
GATE_GOAL     := $(.DEFAULT_GOAL)

GATE_BUILD     = $(BUILD)/gate
GATE_NETLIST   = $(SYNTH_DIR)/large/dld_top.v
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_TIMEOUT  ?= 3600
GATE_SAMPLES  ?= 20000

.PHONY: gate-reset gate-rate

# One run of the reset testbench: $(call gate_run,NAME,PLUSARGS)
# The netlist starts from X: four states, cell models without their specify
# blocks, and the team's macro models. Poppy exits 1 on an $$error, and the
# closing line must be in the log, so that a run cut short fails too.
define gate_run
	@rm -rf $(GATE_BUILD)/$(1) && mkdir -p $(GATE_BUILD)/$(1)
	@echo "gate $(1)"
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(POPPY) sim -nospecify --top dld_gate_reset_tb --seed 1 \
	  -f dv/gate/files.f $(GATE_NETLIST) $(GATE_CELLS) $(2) \
	  > $(GATE_BUILD)/$(1)/sim.log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$status" | tee -a $(GATE_BUILD)/$(1)/sim.log; \
	grep "unknown in" $(GATE_BUILD)/$(1)/sim.log; \
	grep "gate reset:" $(GATE_BUILD)/$(1)/sim.log || { echo "no closing line, see $(GATE_BUILD)/$(1)/sim.log"; exit 1; }; \
	[ $$status -eq 0 ] || exit 1
endef

gate-reset: $(SYNTH_DIR)/large/synth.log dv/gate/files.f dv/gate/dld_gate_reset_tb.sv
	$(call gate_run,reset,)

# The same run with random samples after reset, to time the netlist
gate-rate: $(SYNTH_DIR)/large/synth.log dv/gate/files.f dv/gate/dld_gate_reset_tb.sv
	$(call gate_run,rate,+traffic_cycles=$(GATE_SAMPLES))

# ============================================================================
# Top-level stream on the netlist, outside CI
# ============================================================================
# The ports-only harness (dv/gate/stream.f) on a compiled image of the
# netlist, the platform's RVT cell models and the macro models, in two states
# from a random start. gate-stream-rtl runs the same test on an image of the
# RTL built the same way, for the speed comparison. Both images fill every
# variable at random from the suite's seed (+verilator+rand+reset+2).
$(eval $(call sim_image,gate_stream,dv/gate/stream.f,dld_tb,$(GATE_NETLIST) $(GATE_CELLS),dv/top/public.vlt,dv/tb/dld_tb_clocks.c))
$(eval $(call sim_image,gate_stream_rtl,dv/gate/stream_rtl.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))
$(BUILD)/sim/image/gate_stream/Vtop: $(SYNTH_DIR)/large/synth.log

define gate_stream_suite
$(1)_TOP        := dld_tb
$(1)_IMAGE      := $(1)
$(1)_MODULE     := test_gate_stream
$(1)_DIR        := dv/gate
$(1)_OPTS        = +sample_dir=$(BUILD)/sim/$(1) +max_cycles=8000000 +verilator+rand+reset+2
$(1)_SEED       := 1
$(1)_TIMEOUT    := $(2)
$(1)_PERIOD_PS  := 1653
endef

$(eval $(call gate_stream_suite,gate_stream,10800))
$(eval $(call gate_stream_suite,gate_stream_rtl,900))
$(eval $(call sim_compiled,gate_stream))
$(eval $(call sim_compiled,gate_stream_rtl))

# The test takes its bus models and settings from the top-level tests
$(foreach s,gate_stream gate_stream_rtl,$(eval $(BUILD)/sim/$(s)/results.xml: dv/top/harness.py dv/top/stream.py))

.PHONY: gate-stream gate-stream-rtl

gate-stream: $(BUILD)/sim/gate_stream/results.xml
	@cat $(BUILD)/sim/gate_stream/time.txt $(BUILD)/sim/gate_stream/speed.txt 2>/dev/null || true
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null gate_stream

gate-stream-rtl: $(BUILD)/sim/gate_stream_rtl/results.xml
	@cat $(BUILD)/sim/gate_stream_rtl/time.txt $(BUILD)/sim/gate_stream_rtl/speed.txt 2>/dev/null || true
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null gate_stream_rtl

.DEFAULT_GOAL := $(GATE_GOAL)

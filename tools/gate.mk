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

.DEFAULT_GOAL := $(GATE_GOAL)

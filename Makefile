# ============================================================================
# Makefile : lint, test and elaboration of dillard-demod
# ============================================================================

SHELL   := /bin/bash
BUILD   ?= build
PYTHON  ?= python3
BUILDS  := large small
LARGE_F := rtl/dld_large.f
SMALL_F := rtl/dld_small.f

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include tools/eq.mk
include model/model.mk

SUITES :=
# The top-level suites come first, so that make -j starts the longest ones first
include $(wildcard dv/top/suite.mk) $(sort $(wildcard dv/unit/*/suite.mk))
include dv/coverage.mk
include formal/formal.mk

.PHONY: all lint test speed coverage elab models bounds mer-stages mutants mutant-proofs clean

.DEFAULT_GOAL := all

all: lint test elab models

# ============================================================================
# Lint: Verilator and slang on each build, waivers in rtl/lint.vlt
# ============================================================================
lint:
	verilator --lint-only -Wall --top-module dld_top rtl/lint.vlt -f $(LARGE_F)
	verilator --lint-only -Wall --top-module dld_top rtl/lint.vlt -f $(SMALL_F)
	slang --quiet --top dld_top -f $(LARGE_F)
	slang --quiet --top dld_top -f $(SMALL_F)

# ============================================================================
# Test: every cocotb suite, then one summary over all results
# ============================================================================
$(foreach s,$(SUITES),$(eval $(call $(if $($(s)_IMAGE),sim_compiled,sim_suite),$(s))))

# make -j starts the suites in this order, the longest in CPU time first, and
# then every suite not named here
TEST_ORDER := top_causes_ts tdi top_modechg_hdr top_dram_hung top_stop_nr top_stop_nr_sc \
  top_stop_relock top_echo945_two_iter \
  top_sc_pn595_modes top_modes_nr top_sc_pn945 top_resets top_echo_modes_pn420 \
  top_events top_modes_qam32 top_codeword_fail top_modes_square top_modechg_carrier \
  top_modechg_qam top_lock top_echo_two_iter top_counters top_si_wrong top_realtime \
  top_enable top_modechg_m top_core_reset top_stall top_tuner_reset top_rd_slverr \
  top_tuner_shift0 top_tuner_shift1 top_core_phase3 top_core_phase0 top_tuner_shift2 \
  top_tuner_shift3 top_core_phase2 top_core_phase1 \
  top_causes_dram rx_restart_ppm top_phase_step top_causes_modeq rx rx_restart top_acq_enable_pn945 \
  top_acq_enable_strong_pn945 top_acq_enable_strong top_acq_enable_relock_off \
  top_acq_enable_pn420 top_stop_decoder eq demap \
  top_slverr top_ts_stopped top_sc_pn420 top_doppler acq tdi_small top_two_iter \
  top_newuser top_small acq_events top acq_echo chest top_two_path chest_span fseq \
  acq_pn945 outer eq_sc acq_stop acq_pn595
TEST_SUITES := $(filter $(SUITES),$(TEST_ORDER)) $(filter-out $(TEST_ORDER),$(SUITES))

# Under make test every compiled image is built before the first suite starts,
# so that the long compiled suites do not wait behind short interpreted ones
SIM_IMAGES := $(sort $(foreach s,$(SUITES),$($(s)_IMAGE)))
ifneq ($(filter test all,$(or $(MAKECMDGOALS),all)),)
$(foreach s,$(SUITES),$(eval $(BUILD)/sim/$(s)/results.xml: | $(SIM_IMAGES:%=$(BUILD)/sim/image/%/Vtop)))
endif

test: $(foreach s,$(TEST_SUITES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TEST_SUITES)

test-%: $(BUILD)/sim/%/results.xml
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $*

# Cycles and CPU seconds of every suite from its last run, in cycles of
# NAME_PERIOD_PS (2,000 ps where a suite names none)
SPEED_SUITES ?= $(SUITES)

speed:
	@$(PYTHON) dv/report.py --speed --build $(BUILD)/sim \
	  $(foreach s,$(SPEED_SUITES),$(s)=$(or $($(s)_PERIOD_PS),2000)$(if $($(s)_IMAGE),:$($(s)_IMAGE)))

# ============================================================================
# Models: self-checks of the reference model, and the accuracy bounds
# ============================================================================
MODEL_CHECKS := tables chain units unit_models

models:
	@fail=0; for t in $(MODEL_CHECKS); do \
	  $(PYTHON) dv/model/tests/test_$$t.py || fail=1; done; exit $$fail

bounds:
	$(PYTHON) dv/model/bounds.py

mer-stages:
	$(PYTHON) dv/model/mer_stages.py

# ============================================================================
# Mutants: each row of dv/mutants/mutants.tsv against its catching test, and
# the equivalence proofs of the rows that no test can see
# ============================================================================
MUTANT_UNITS := frontend acq fring chest hdrrm xform eq fdi tdi demap ldpc outer ctrl
MUTANT_JOBS  ?= $(shell nproc)

mutants:
	@status=0; \
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS) || status=1; \
	$(PYTHON) dv/mutants/equiv.py --jobs $(MUTANT_JOBS) --build $(BUILD)/equiv || status=1; \
	exit $$status

mutant-proofs:
	$(PYTHON) dv/mutants/equiv.py --jobs $(MUTANT_JOBS) --build $(BUILD)/equiv

# ============================================================================
# Elaboration: synthesis reads each whole build
# ============================================================================
elab:
	$(call elab_build,$(LARGE_F),)
	$(call elab_build,$(SMALL_F),)

clean:
	rm -rf $(BUILD)

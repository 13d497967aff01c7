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

.PHONY: all lint test speed coverage elab models bounds mutants mutant-proofs clean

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

test: $(foreach s,$(SUITES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(SUITES)

test-%: $(BUILD)/sim/%/results.xml
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $*

# Speed of every suite from its last results, in cycles of NAME_PERIOD_PS
speed:
	@$(PYTHON) dv/report.py --speed --build $(BUILD)/sim \
	  $(foreach s,$(SUITES),$(s)$(if $($(s)_PERIOD_PS),=$($(s)_PERIOD_PS)))

# ============================================================================
# Coverage: line and branch coverage of one compiled suite, outside CI
# ============================================================================
# The suite's image is built in plain Verilator with line coverage, whose
# points include both arms of every branch.
COVERAGE_SUITE ?= top
COVERAGE_BUILD := $(BUILD)/coverage

coverage:
	rm -rf $(COVERAGE_BUILD)
	$(MAKE) BUILD=$(COVERAGE_BUILD) VERILATE=verilator VERILATE_ADD=--coverage-line \
	  SIM_PLUSARGS=+verilator+coverage+file+$(COVERAGE_BUILD)/coverage.dat \
	  test-$(COVERAGE_SUITE)
	test -s $(COVERAGE_BUILD)/coverage.dat
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 \
	  $(COVERAGE_BUILD)/coverage.dat | tee $(COVERAGE_BUILD)/summary.txt

# ============================================================================
# Models: self-checks of the reference model, and the accuracy bounds
# ============================================================================
MODEL_CHECKS := tables chain units unit_models

models:
	@fail=0; for t in $(MODEL_CHECKS); do \
	  $(PYTHON) dv/model/tests/test_$$t.py || fail=1; done; exit $$fail

bounds:
	$(PYTHON) dv/model/bounds.py

# ============================================================================
# Mutants: each row of dv/mutants/mutants.tsv against its catching test, and
# the equivalence proofs of the rows that no test can see
# ============================================================================
MUTANT_UNITS := frontend acq fring chest hdrrm xform eq fdi tdi demap ldpc outer ctrl
MUTANT_JOBS  ?= 4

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

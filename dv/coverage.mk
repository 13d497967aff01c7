# ============================================================================
# coverage.mk : line, branch and cover point coverage in Verilator
# ============================================================================

# Suites run for coverage. The top-level suites share one image with the
# cover points bound in, and every unit suite gets an image of its own.
# top_short is the top suite without its stream test, because one stream on
# the instrumented image takes more than half the CPU time budget. The
# streams that reach the cover points are run by naming them, for example
# COVERAGE_TOP_SUITES="top top_modes_qam32 top_modes_nr top_resets".
COVERAGE_TOP_SUITES  ?= top_short
COVERAGE_UNIT_SUITES ?= ctrl outer demap fring frontend fseq hdrrm eq ldpc tdi xform chest acq
COVERAGE_SUITES      := $(COVERAGE_TOP_SUITES) $(COVERAGE_UNIT_SUITES)
COVERAGE_BUILD       := $(BUILD)/coverage
COVERAGE_JOBS        ?= 8

# The run-once code of the images is compiled without optimization and the
# rest at -O1, which shortens the compile of the instrumented top level
COVERAGE_OPT         ?= OPT_SLOW=-O0 OPT_FAST=-O1

# ============================================================================
# Coverage build: plain Verilator images, one data file per suite
# ============================================================================
ifdef COVERAGE_RUN

VERILATE     := verilator
VERILATE_ADD := --coverage-line --coverage-user
SIM_PLUSARGS  = +verilator+coverage+file+$$(@D)/coverage.dat

$(eval $(call sim_image,cov_top,dv/coverage/files_top.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))
$(eval $(call sim_image,cov_top_small,dv/coverage/files_top_small.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))

SUITES             += top_short
top_short_TOP      := dld_tb
top_short_MODULE   := test_top
top_short_FILTER   := \.(outputs_quiet_in_reset|apb_unmapped_first_cycle|status_reset_value|table_readback|table_access_refused)\Z
top_short_DIR      := dv/top
top_short_OPTS      = +sample_dir=$(BUILD)/sim/top_short +record_dir=$(BUILD)/sim/top_short \
                      +max_cycles=8000000
top_short_SEED     := 1
top_short_TIMEOUT  := 1500

$(foreach s,$(filter-out top_small,$(COVERAGE_TOP_SUITES)),$(eval $(s)_IMAGE := cov_top))
$(foreach s,$(filter top_small,$(COVERAGE_TOP_SUITES)),$(eval $(s)_IMAGE := cov_top_small))

# A unit suite that already runs compiled keeps its own image
define coverage_unit_image
$$(eval $$(call sim_image,cov_$(1),$($(1)_FILES),$($(1)_TOP),$(filter -G%,$($(1)_OPTS))))
$(1)_IMAGE := cov_$(1)
endef

$(foreach s,$(COVERAGE_UNIT_SUITES),$(if $($(s)_IMAGE),,$(eval $(call coverage_unit_image,$(s)))))

# Instrumented images run slower, so every limit is doubled
$(foreach s,$(COVERAGE_SUITES),$(eval $(s)_TIMEOUT := $(shell echo $$(( 2 * $(or $($(s)_TIMEOUT),600) )))))

endif

# ============================================================================
# Target: run the suites, merge their data, report and judge
# ============================================================================
.PHONY: coverage

coverage:
	rm -rf $(COVERAGE_BUILD)
	-$(MAKE) -j$(COVERAGE_JOBS) BUILD=$(COVERAGE_BUILD) COVERAGE_RUN=1 $(COVERAGE_OPT) \
	  $(foreach s,$(COVERAGE_SUITES),$(COVERAGE_BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) $(COVERAGE_SUITES)

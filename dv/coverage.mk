# ============================================================================
# coverage.mk : line, branch and cover point coverage in Verilator
# ============================================================================

# Suites run for coverage. Every unit suite gets an image with line and user
# coverage, and the units that hold cover points of the test plan bind their
# cover checker through dv/coverage/UNIT.f. No top-level suite is in the
# default set, because the instrumented top-level image alone takes more than
# the step's CPU budget to build and dld_top holds no procedural code of its
# own. A top-level suite can be named, for example COVERAGE_TOP_SUITES=top_short.
COVERAGE_TOP_SUITES  ?=
COVERAGE_UNIT_SUITES ?= ctrl ctrl_small outer demap fring frontend fseq hdrrm eq ldpc tdi chest acq
COVERAGE_SUITES      := $(COVERAGE_TOP_SUITES) $(COVERAGE_UNIT_SUITES)
COVERAGE_BUILD       := $(BUILD)/coverage
COVERAGE_JOBS        ?= $(shell nproc)
COVERAGE_NOTHING     :=
COVERAGE_SPACE       := $(COVERAGE_NOTHING) $(COVERAGE_NOTHING)

# Tests run for coverage in the longer suites, chosen from runs of one test
# at a time. A left-out test that was run alone reaches no cover point that
# these miss, and adds fewer than one line or branch point for every ten CPU
# seconds that it takes. The longest tests were not run alone. Every test
# still runs in make test. A suite not named here runs whole.
outer_COVERAGE_TESTS  := bch_t2_errors full_fifo_drops_whole_packets \
                         table_readback unconverged_sync_byte_bridged \
                         stop_discards_and_idles \
                         flywheel_loses_and_regains_sync \
                         clean_wrong_sync_byte_drops_lock \
                         short_codeword_realigned \
                         held_packets_dropped_at_confirmation
fring_COVERAGE_TESTS  := record_limit reset_and_stop_under_traffic
fseq_COVERAGE_TESTS   := reset_mid_frame enable_cleared
hdrrm_COVERAGE_TESTS  := two_path_pn420_noiseless iteration2_enable_cleared \
                         long_echo_pn945_noisy enable_cleared_mid_stream \
                         common_phase_turns
eq_COVERAGE_TESTS     := table_readback si_fail_and_manual reset_mid_pass \
                         edge_carriers mul_w_pass float_reference lost_frame \
                         slice_pass_modes mul_h_pass
ldpc_COVERAGE_TESTS   := reserved_rate not_converged table_readback \
                         table_reads_during_decode table_limits_refused \
                         output_stall_holds_decoder
tdi_COVERAGE_TESTS    := timeout_oldest_age order_m2 dram_never_answers \
                         write_slverr_retried read_slverr_retried \
                         read_slverr_erased
chest_COVERAGE_TESTS  := one_path_pn420 window_echo_40us_pn420 \
                         enable_cleared_cfr_word_on_offer pn595_two_path \
                         zero_db_echo_40us_pn945 no_signal_null_tap \
                         tap_overflow enable_cleared_tap_on_offer \
                         window_corr_pn945
acq_COVERAGE_TESTS    := table_readback pn420_carrier_at_sync
demap_COVERAGE_TESTS  := llr_codewords nr_codewords nr_phase_switch nr_table \
                         qam32_codewords reset_under_traffic \
                         mode_change_mid_codeword stop_empties_gearbox \
                         phase_search_skips_older_codewords


# The run-once code of the images is compiled without optimization and the
# rest at -O1. The Verilator runtime is the same in every image, so a
# compiler cache in the coverage folder builds it once.
COVERAGE_OPT         ?= OPT_SLOW=-O0 OPT_FAST=-O1 OBJCACHE=$(shell command -v ccache)

# ============================================================================
# Coverage build: plain Verilator images, one data file per suite
# ============================================================================
ifdef COVERAGE_RUN

export CCACHE_DIR := $(abspath $(COVERAGE_BUILD))/ccache

VERILATE     := verilator
VERILATE_ADD := --coverage-line --coverage-user
SIM_PLUSARGS  = +verilator+coverage+file+$$(@D)/coverage.dat

$(eval $(call sim_image,cov_top,dv/top/files.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))
$(eval $(call sim_image,cov_top_small,dv/top/files_small.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))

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

# Unit suites with the same files, top and parameters share one image, named
# after the top and parameters. A suite that runs compiled in make test gets a
# Verilator image here too, and the parameters that its own image takes
# outside its options are named below.
tdi_small_COVERAGE_PARAMS := -GSMALL=1

coverage_params     = $(or $($(1)_COVERAGE_PARAMS),$(filter -G%,$($(1)_OPTS)))
coverage_files      = $(or $(wildcard dv/coverage/$(word 3,$(subst /, ,$($(1)_FILES))).f),$($(1)_FILES))
coverage_image_name = cov_$($(1)_TOP)$(subst $(COVERAGE_SPACE),,$(subst =,_,$(subst -G,_,$(call coverage_params,$(1)))))

define coverage_unit_image
$$(eval $$(call sim_image,$(call coverage_image_name,$(1)),$(call coverage_files,$(1)),$($(1)_TOP),$(call coverage_params,$(1))))
endef

$(foreach i,$(sort $(foreach s,$(COVERAGE_UNIT_SUITES),$(call coverage_image_name,$(s)))),\
  $(eval $(call coverage_unit_image,$(firstword $(foreach s,$(COVERAGE_UNIT_SUITES),\
    $(if $(filter $(i),$(call coverage_image_name,$(s))),$(s)))))))
$(foreach s,$(COVERAGE_UNIT_SUITES),$(eval $(s)_IMAGE := $(call coverage_image_name,$(s))))
$(foreach s,$(COVERAGE_UNIT_SUITES),$(if $($(s)_COVERAGE_TESTS),\
  $(eval $(s)_FILTER := \.($(subst $(COVERAGE_SPACE),|,$(strip $($(s)_COVERAGE_TESTS))))\Z)))

# The images of the frame ring and small control suites are built first, one
# of each timing form of the runtime, so that the images built after them take
# the runtime from the cache instead of compiling it side by side
COVERAGE_SEEDS  := $(foreach s,$(filter fring ctrl_small,$(COVERAGE_UNIT_SUITES)),$(call coverage_image_name,$(s)))
COVERAGE_IMAGES := $(sort $(foreach s,$(COVERAGE_UNIT_SUITES),$(call coverage_image_name,$(s))))
$(foreach i,$(filter-out $(COVERAGE_SEEDS),$(COVERAGE_IMAGES)),\
  $(eval $(BUILD)/sim/image/$(i)/Vtop: | $(COVERAGE_SEEDS:%=$(BUILD)/sim/image/%/Vtop)))

# Instrumented images run slower, so every limit is doubled
$(foreach s,$(COVERAGE_SUITES),$(eval $(s)_TIMEOUT := $(shell echo $$(( 2 * $(or $($(s)_TIMEOUT),600) )))))

endif

# ============================================================================
# Target: run the suites, merge their data, report and judge
# ============================================================================
# The top-level streams of make test count the cover points of the test plan
# in a bound checker of their own (dld_top_cover), because their compiled
# images build no covergroup. Their count files are read beside the unit
# data, and a stream that has not run is run first.
COVERAGE_COUNT_SUITES = $(foreach s,$(TEST_SUITES),$(if $(filter top top_small,$($(s)_IMAGE)),$(s)))

.PHONY: coverage

coverage: $(foreach s,$(COVERAGE_COUNT_SUITES),$(BUILD)/sim/$(s)/results.xml)
	rm -rf $(COVERAGE_BUILD)
	-$(MAKE) -j$(COVERAGE_JOBS) BUILD=$(COVERAGE_BUILD) COVERAGE_RUN=1 $(COVERAGE_OPT) \
	  $(foreach s,$(COVERAGE_SUITES),$(COVERAGE_BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) $(COVERAGE_SUITES) \
	  $(foreach s,$(COVERAGE_COUNT_SUITES),--counts $(s)=$(BUILD)/sim/$(s)/cover_counts.tsv) \
	  $(foreach s,$(COVERAGE_SUITES),$(if $($(s)_COVERAGE_TESTS),--tests $(s)=$(subst $(COVERAGE_SPACE),$(COMMA),$(strip $($(s)_COVERAGE_TESTS)))))

# Every top-level suite runs on one compiled image of the harness
$(eval $(call sim_image,top,dv/top/files.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))

SUITES            += top
top_TOP           := dld_tb
top_IMAGE         := top
top_MODULE        := test_top
top_DIR           := dv/top
top_OPTS           = +sample_dir=$(BUILD)/sim/top +record_dir=$(BUILD)/sim/top +max_cycles=8000000
top_SEED          := 1
top_TIMEOUT       := 3000
top_PERIOD_PS     := 1653

# ============================================================================
# Stream tests of many frames, one suite each
# ============================================================================
# Each stream test of test_top_long.py is a suite of its own, so that make -j
# runs them side by side: $(call top_stream,SUITE,TEST,FRAMES)
# The cycle backstop and the time-out follow the number of frames.
define top_stream
SUITES            += $(1)
TOP_LONG          += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_long
$(1)_FILTER       := \.$(2)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=$(shell echo $$(( ($(3) + 4) * 400000 )))
$(1)_SEED         := 1
$(1)_TIMEOUT      := $(shell echo $$(( ($(3) + 4) * 150 )))
$(1)_PERIOD_PS    := 1653
endef

# Longest first, so that make -j starts them first
TOP_LONG :=
$(eval $(call top_stream,top_lock,lock_at_150khz,34))
$(eval $(call top_stream,top_ppm_fast,tuner_100ppm_fast,30))
$(eval $(call top_stream,top_ppm_slow,tuner_100ppm_slow,30))
$(eval $(call top_stream,top_core_reset,core_reset_mid_traffic,16))
$(eval $(call top_stream,top_enable,enable_cleared_mid_traffic,16))
$(eval $(call top_stream,top_tuner_reset,tuner_reset_mid_traffic,18))
$(eval $(call top_stream,top_stall,axi_long_stall,14))
$(eval $(call top_stream,top_echo,echo_0db_40us,12))
$(eval $(call top_stream,top_mode_change,mode_change_mid_stream,12))
$(eval $(call top_stream,top_codeword_fail,codeword_fails_are_flagged,12))
$(eval $(call top_stream,top_slverr,axi_write_slverr,12))
$(eval $(call top_stream,top_two_path,two_path_decode,8))
$(eval $(call top_stream,top_two_iter,two_iterations_decode,8))
$(eval $(call top_stream,top_echo_two_iter,echo_40us_two_iter,12))

# All of them at once, with one summary
.PHONY: test-top_long
test-top_long: $(foreach s,$(TOP_LONG),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_LONG)

# ============================================================================
# Stream tests with the registers at their reset values, one suite each
# ============================================================================
define top_newuser
SUITES            += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_newuser
$(1)_FILTER       := \.$(2)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) +max_cycles=8000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 3600
$(1)_PERIOD_PS    := 1653
endef

$(eval $(call top_newuser,top_newuser,decode_reset_values))
$(eval $(call top_newuser,top_newuser_low,decode_reset_values_low_level))

# ============================================================================
# DRAM errors, resets, counters and interrupts, one suite each
# ============================================================================
# $(call top_errors,SUITE,TESTS,FRAMES), TESTS a regular expression of names
define top_errors
SUITES            += $(1)
TOP_ERRORS        += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_errors
$(1)_FILTER       := \.($(2))\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=$(shell echo $$(( ($(3) + 4) * 400000 )))
$(1)_SEED         := 1
$(1)_TIMEOUT      := $(shell echo $$(( ($(3) + 4) * 150 )))
$(1)_PERIOD_PS    := 1653
endef

TOP_ERRORS :=
$(eval $(call top_errors,top_dram_hung,dram_never_answers,26))
$(eval $(call top_errors,top_resets,resets_alone_mid_traffic,24))
$(eval $(call top_errors,top_counters,counters_lock_and_frames,18))
$(eval $(call top_errors,top_rd_slverr,axi_read_slverr,12))
$(eval $(call top_errors,top_events,apb_error_count_saturates|ldpc_table_out_of_limits|fifo_overflow_raised|fifo_overflow_triple_rate|si_fail_and_tap_overflow,12))

.PHONY: test-top_errors
test-top_errors: $(foreach s,$(TOP_ERRORS),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_ERRORS)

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
# Each stream test is a suite of its own, so that make -j runs them side by
# side: $(call top_suite,GROUP,MODULE,SUITE,TESTS,FRAMES), TESTS a regular
# expression of test names of MODULE and GROUP the list the suite joins.
# The cycle backstop and the time-out follow the number of frames.
define top_suite
SUITES            += $(3)
$(1)              += $(3)
$(3)_TOP          := dld_tb
$(3)_IMAGE        := top
$(3)_MODULE       := $(2)
$(3)_FILTER       := \.($(4))\Z
$(3)_DIR          := dv/top
$(3)_OPTS          = +sample_dir=$(BUILD)/sim/$(3) +record_dir=$(BUILD)/sim/$(3) \
                     +max_cycles=$(shell echo $$(( ($(5) + 4) * 400000 )))
$(3)_SEED         := 1
$(3)_TIMEOUT      := $(shell echo $$(( ($(5) + 4) * 150 )))
$(3)_PERIOD_PS    := 1653
endef

# Longest first, so that make -j starts them first
TOP_LONG :=
$(eval $(call top_suite,TOP_LONG,test_top_long,top_lock,lock_at_150khz,14))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_core_reset,core_reset_mid_traffic,16))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_enable,enable_cleared_mid_traffic,16))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_tuner_reset,tuner_reset_mid_traffic,18))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_stall,axi_long_stall,14))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_echo,echo_0db_40us,12))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_mode_change,mode_change_mid_stream,12))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_codeword_fail,codeword_fails_are_flagged,12))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_slverr,axi_write_slverr,12))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_two_path,two_path_decode,8))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_two_iter,two_iterations_decode,8))
$(eval $(call top_suite,TOP_LONG,test_top_long,top_echo_two_iter,echo_40us_two_iter,12))

# All of them at once, with one summary
.PHONY: test-top_long
test-top_long: $(foreach s,$(TOP_LONG),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_LONG)

# ============================================================================
# Enable placed before a header while the AGC settles, one suite each
# ============================================================================
# Each stream stops three frames after lock, so a passing case plays about
# ten frames and a case without lock eleven.
TOP_ACQ :=
$(eval $(call top_suite,TOP_ACQ,test_top_acq_enable,top_acq_enable_pn420,enable_before_header_pn420,14))
$(eval $(call top_suite,TOP_ACQ,test_top_acq_enable,top_acq_enable_relock_off,enable_before_header_pn420_relock_off,14))
$(eval $(call top_suite,TOP_ACQ,test_top_acq_enable,top_acq_enable_pn945,enable_before_header_pn945,14))
# Strong input with a 0 dB echo, the AGC falling from unity after the enable
$(eval $(call top_suite,TOP_ACQ,test_top_acq_enable,top_acq_enable_strong,enable_before_header_strong_echo,10))
$(eval $(call top_suite,TOP_ACQ,test_top_acq_enable,top_acq_enable_strong_pn945,enable_before_header_strong_echo_pn945,10))

.PHONY: test-top_acq
test-top_acq: $(foreach s,$(TOP_ACQ),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_ACQ)

# ============================================================================
# Clock offset soaks, outside CI
# ============================================================================
# make soak runs the 30-frame streams with the tuner 100 ppm off, before a
# release. They are taken out of SUITES, so make test does not run them.
SOAK_CASES :=
$(eval $(call top_suite,SOAK_CASES,test_top_long,top_ppm_fast,tuner_100ppm_fast,30))
$(eval $(call top_suite,SOAK_CASES,test_top_long,top_ppm_slow,tuner_100ppm_slow,30))
SUITES := $(filter-out $(SOAK_CASES),$(SUITES))
$(foreach s,$(SOAK_CASES),$(eval $(call sim_compiled,$(s))))

.PHONY: soak
soak: $(foreach s,$(SOAK_CASES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(SOAK_CASES)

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

TOP_ERRORS :=
$(eval $(call top_suite,TOP_ERRORS,test_top_errors,top_dram_hung,dram_never_answers,40))
$(eval $(call top_suite,TOP_ERRORS,test_top_errors,top_resets,resets_alone_mid_traffic,24))
$(eval $(call top_suite,TOP_ERRORS,test_top_errors,top_counters,counters_lock_and_frames,18))
$(eval $(call top_suite,TOP_ERRORS,test_top_errors,top_rd_slverr,axi_read_slverr,12))
$(eval $(call top_suite,TOP_ERRORS,test_top_errors,top_events,apb_error_count_saturates|ldpc_table_out_of_limits|fifo_overflow_raised|fifo_overflow_triple_rate|si_fail_and_tap_overflow,12))
# Two streams of 9 frames, on the harness's DRAM model and on AxiRam
$(eval $(call top_suite,TOP_ERRORS,test_top_backpressure,top_dram_axiram,dram_sv_model|dram_axiram,18))

.PHONY: test-top_errors
test-top_errors: $(foreach s,$(TOP_ERRORS),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_ERRORS)

# ============================================================================
# Timing loop restart at each input sample phase, one suite each
# ============================================================================
# A core reset alone restarts the front end at one of four sample phases of
# a symbol, and a tuner reset alone moves the samples by one of four against
# the running loop. Each stream holds one of them.
TOP_RESTART :=
$(foreach p,0 1 2 3,\
  $(eval $(call top_suite,TOP_RESTART,test_top_restart,top_core_phase$(p),core_reset_phase_$(p),17)))
$(foreach s,0 1 2 3,\
  $(eval $(call top_suite,TOP_RESTART,test_top_restart,top_tuner_shift$(s),tuner_reset_shift_$(s),17)))

.PHONY: test-top_restart
test-top_restart: $(foreach s,$(TOP_RESTART),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_RESTART)

# ============================================================================
# Data and header modes, one suite per stream
# ============================================================================

TOP_MODES :=
$(eval $(call top_suite,TOP_MODES,test_top_modes,top_modes_square,square_modes_pn420,16))
$(eval $(call top_suite,TOP_MODES,test_top_modes,top_modes_qam32,qam32_phase_search_pn595,18))
$(eval $(call top_suite,TOP_MODES,test_top_modes,top_modes_nr,nr_modes_pn945,16))
$(eval $(call top_suite,TOP_MODES,test_top_modes,top_modes_qam32_reset,qam32_search_count4_pn595,18))

.PHONY: test-top_modes
test-top_modes: $(foreach s,$(TOP_MODES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_MODES)

# ============================================================================
# Mode changes signalled mid-stream, one suite per stream
# ============================================================================

TOP_MODECHG :=
$(eval $(call top_suite,TOP_MODECHG,test_top_modechg,top_modechg_hdr,header_mode_change,26))
$(eval $(call top_suite,TOP_MODECHG,test_top_modechg,top_modechg_carrier,carrier_change,16))
$(eval $(call top_suite,TOP_MODECHG,test_top_modechg,top_modechg_m,m_change_by_si,14))
$(eval $(call top_suite,TOP_MODECHG,test_top_modechg,top_modechg_qam,qam_change_two_iter,16))
# Lock, a frame with a wrong SI, a change of M two frames later and the M = 2 fill
$(eval $(call top_suite,TOP_MODECHG,test_top_si,top_si_wrong,si_wrong_one_frame,14))

.PHONY: test-top_modechg
test-top_modechg: $(foreach s,$(TOP_MODECHG),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_MODECHG)

# ============================================================================
# Small build at the top level, on an image of its own
# ============================================================================
$(eval $(call sim_image,top_small,dv/top/files_small.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))

SUITES            += top_small
top_small_TOP     := dld_tb
top_small_IMAGE   := top_small
top_small_MODULE  := test_top_small
top_small_FILTER  := \.small_build_stream\Z
top_small_DIR     := dv/top
top_small_OPTS     = +sample_dir=$(BUILD)/sim/top_small +record_dir=$(BUILD)/sim/top_small \
                     +max_cycles=5000000
top_small_SEED    := 1
top_small_TIMEOUT := 1800
top_small_PERIOD_PS := 1653

# ============================================================================
# Small build decoding through the whole deinterleaver delay, outside CI
# ============================================================================
# At M = 240 the first symbol leaves the deinterleaver about 170 frames after
# it entered, so make small-decode plays 192 frames in one run of several
# hours. It runs without records, whose replay over that many frames would
# outlast the run itself. top_small replays each unit up to the
# deinterleaver over eight frames of the same build.
SUITES                   += top_small_decode
top_small_decode_TOP     := dld_tb
top_small_decode_IMAGE   := top_small
top_small_decode_MODULE  := test_top_small
top_small_decode_FILTER  := \.small_build_decode\Z
top_small_decode_DIR     := dv/top
top_small_decode_OPTS     = +sample_dir=$(BUILD)/sim/top_small_decode +max_cycles=$(shell echo $$(( 196 * 400000 )))
top_small_decode_SEED    := 1
top_small_decode_TIMEOUT := 21600
top_small_decode_PERIOD_PS := 1653
SUITES := $(filter-out top_small_decode,$(SUITES))
$(eval $(call sim_compiled,top_small_decode))

.PHONY: small-decode
small-decode: $(BUILD)/sim/top_small_decode/results.xml
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null top_small_decode

# ============================================================================
# Frames to lock, outside CI
# ============================================================================
# make lock runs every case, prints each one's frames to lock and fails if a
# case misses 30 frames. A case stops at lock, so a failing one takes longest.
# The lock rule cases print their counters and lock times instead.
# No known-failures list applies, so that a listed case still fails the target.
define top_lock_case
LOCK_CASES        += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_acq_lock
$(1)_FILTER       := \.$(1)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=14000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 5400
$(1)_PERIOD_PS    := 1653
endef

LOCK_CASES :=
$(eval $(call top_lock_case,lock_tuner_100ppm_fast))
$(eval $(call top_lock_case,lock_tuner_100ppm_slow))
$(eval $(call top_lock_case,lock_echo_0db_40us))
$(eval $(call top_lock_case,lock_pn420_minus_150khz))
$(eval $(call top_lock_case,lock_pn420_minus_75khz))
$(eval $(call top_lock_case,lock_pn420_zero))
$(eval $(call top_lock_case,lock_pn420_plus_75khz))
$(eval $(call top_lock_case,lock_pn420_plus_150khz))
$(eval $(call top_lock_case,lock_pn595_plus_150khz))
$(eval $(call top_lock_case,lock_pn945_minus_150khz))
$(eval $(call top_lock_case,lock_relock_frame_rate_step))
$(foreach s,$(LOCK_CASES),$(eval $(call sim_compiled,$(s))))

# Lock rule: SI never decided, with the relock rule on and off, and a fine
# carrier loop left one frame rate off
define top_lock_rule_case
LOCK_CASES        += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_lock_rule
$(1)_FILTER       := \.$(1)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=16000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 5400
$(1)_PERIOD_PS    := 1653
endef

$(eval $(call top_lock_rule_case,frame_rate_step_relocks))
$(eval $(call top_lock_rule_case,si_undecided_relocks))
$(eval $(call top_lock_rule_case,si_undecided_relock_off))
$(foreach s,frame_rate_step_relocks si_undecided_relocks si_undecided_relock_off,\
  $(eval $(call sim_compiled,$(s))))

.PHONY: lock
lock: $(foreach s,$(LOCK_CASES),$(BUILD)/sim/$(s)/results.xml)
	@for s in $(LOCK_CASES); do \
	  if [ -f $(BUILD)/sim/$$s/lock.txt ]; then cat $(BUILD)/sim/$$s/lock.txt; \
	  else echo "$$s: no figure"; fi; done
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null $(LOCK_CASES)

# ============================================================================
# Equalized MER against the floating-point chain, outside CI
# ============================================================================
# make mer prints each channel's MER beside the float chain's and fails if one
# falls more than 0.5 dB short. Every channel runs in both carrier modes, the
# single-carrier case named with _sc.
define top_mer_case
MER_CASES         += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_mer
$(1)_FILTER       := \.$(1)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=8000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 3000
$(1)_PERIOD_PS    := 1653
endef

MER_CASES :=
$(foreach c,awgn two_path dense echo_pn420 echo_0db_40us long_pn945 doppler_20hz,\
  $(eval $(call top_mer_case,mer_$(c)))$(eval $(call top_mer_case,mer_$(c)_sc)))
# PN945 64QAM with two iterations and the transmitter 100 ppm slow, 15 frames
$(eval $(call top_mer_case,mer_awgn_pn945_100ppm))
mer_awgn_pn945_100ppm_TIMEOUT := 5400
$(foreach s,$(MER_CASES),$(eval $(call sim_compiled,$(s))))

.PHONY: mer
mer: $(foreach s,$(MER_CASES),$(BUILD)/sim/$(s)/results.xml)
	@for s in $(MER_CASES); do \
	  if [ -f $(BUILD)/sim/$$s/mer.txt ]; then cat $(BUILD)/sim/$$s/mer.txt; \
	  else echo "$$s: no figure"; fi; done
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null $(MER_CASES)

# ============================================================================
# Echo and Doppler channels, one suite per stream
# ============================================================================

TOP_CHANNELS :=
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_echo_modes_pn945,echo_40us_modes_pn945,13))
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_echo_modes_pn420,echo_40us_modes_pn420,10))
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_doppler,doppler_two_path,10))
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_doppler_fast,doppler_two_path_fast,10))
# Lock, the three frames around the two carrier steps and the tail
$(eval $(call top_suite,TOP_CHANNELS,test_top_carrier,top_phase_step,phase_step_after_lock,11))
# Eight PN945 frames to lock, two counted and the tail
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_echo_qam32_two_iter,echo_40us_qam32_two_iter,12))
$(eval $(call top_suite,TOP_CHANNELS,test_top_channels,top_echo_nr_two_iter,echo_40us_nr_two_iter,12))
# Equalized MER at PN945 with the transmitter 100 ppm slow, the 12-frame form
# of the make mer case
$(eval $(call top_suite,TOP_CHANNELS,test_top_mer,top_mer_ppm,mer_awgn_100ppm_short,12))

.PHONY: test-top_channels
test-top_channels: $(foreach s,$(TOP_CHANNELS),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_CHANNELS)

# ============================================================================
# Single-carrier streams, one suite each
# ============================================================================

TOP_SC :=
$(eval $(call top_suite,TOP_SC,test_top_sc,top_sc_pn945,sc_pn945_two_iter,11))
$(eval $(call top_suite,TOP_SC,test_top_sc,top_sc_pn945_one,sc_pn945_one_iter,11))
$(eval $(call top_suite,TOP_SC,test_top_sc,top_sc_pn420,sc_pn420_one_iter,9))
$(eval $(call top_suite,TOP_SC,test_top_sc,top_sc_pn420_two,sc_pn420_two_iter,11))
# PN595 lock, then 4QAM, 4QAM-NR and the 32QAM phase search in one stream
$(eval $(call top_suite,TOP_SC,test_top_sc,top_sc_pn595_modes,sc_pn595_modes,17))

.PHONY: test-top_sc
test-top_sc: $(foreach s,$(TOP_SC),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_SC)

# ============================================================================
# Long echo at the end of the PN945 span, one suite per iteration count
# ============================================================================
TOP_ECHO945 :=
$(eval $(call top_suite,TOP_ECHO945,test_top_long,top_echo945,echo_125us,12))
$(eval $(call top_suite,TOP_ECHO945,test_top_long,top_echo945_two_iter,echo_125us_two_iter,12))

# ============================================================================
# LDPC real-time budget with the decoder at its reset values
# ============================================================================
TOP_REALTIME :=
$(eval $(call top_suite,TOP_REALTIME,test_top_realtime,top_realtime,realtime_budget_64qam,13))
$(eval $(call top_suite,TOP_REALTIME,test_top_realtime,top_realtime_limit,realtime_limit_64qam,13))

# ============================================================================
# Interrupt causes from stream disturbances, one suite each
# ============================================================================

TOP_CAUSES :=
$(eval $(call top_suite,TOP_CAUSES,test_top_causes,top_causes_ts,ts_consumer_stalls|noise_burst_aborts,29))
$(eval $(call top_suite,TOP_CAUSES,test_top_causes,top_causes_dram,dram_stall_overruns_ring,16))
$(eval $(call top_suite,TOP_CAUSES,test_top_causes,top_causes_modeq,mode_changes_fill_queue,16))
# Lock, three frames stopped and the frames that drain the FIFO after it
$(eval $(call top_suite,TOP_CAUSES,test_top_backpressure,top_ts_stopped,ts_consumer_stopped,13))

.PHONY: test-top_causes
test-top_causes: $(foreach s,$(TOP_CAUSES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(TOP_CAUSES)

# ============================================================================
# Frame processing time with frames back to back, outside CI
# ============================================================================
# make throughput prints each case's worst frame time against the frame time
# and fails if one exceeds it. Cases run on the top image, one suite each.
define top_tput_case
TPUT_CASES        += $(1)
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_tput
$(1)_FILTER       := \.$(1)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=8000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 2400
$(1)_PERIOD_PS    := 1653
endef

TPUT_MC :=
TPUT_SC :=
$(foreach c,mc1_pn420 mc1_pn595 mc1_pn945 mc2_pn420 mc2_pn595 mc2_pn945 overlap_mc2_pn945 replay_mc2_pn945,\
  $(eval $(call top_tput_case,tput_$(c)))$(eval TPUT_MC += tput_$(c)))
$(foreach c,sc1_pn420 sc1_pn595 sc1_pn945 sc2_pn420 sc2_pn595 sc2_pn945,\
  $(eval $(call top_tput_case,tput_$(c)))$(eval TPUT_SC += tput_$(c)))
$(foreach s,$(TPUT_CASES),$(eval $(call sim_compiled,$(s))))

define tput_summary
	@for s in $(1); do \
	  if [ -f $(BUILD)/sim/$$s/frame_time.txt ]; then cat $(BUILD)/sim/$$s/frame_time.txt; \
	  else echo "$$s: no figure"; fi; done
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(1)
endef

.PHONY: throughput throughput-mc throughput-sc
throughput: $(foreach s,$(TPUT_CASES),$(BUILD)/sim/$(s)/results.xml)
	$(call tput_summary,$(TPUT_CASES))

throughput-mc: $(foreach s,$(TPUT_MC),$(BUILD)/sim/$(s)/results.xml)
	$(call tput_summary,$(TPUT_MC))

throughput-sc: $(foreach s,$(TPUT_SC),$(BUILD)/sim/$(s)/results.xml)
	$(call tput_summary,$(TPUT_SC))

# ============================================================================
# Enable cleared while units hold work
# ============================================================================
TOP_STOP :=
$(eval $(call top_suite,TOP_STOP,test_top_stop,top_stop_decoder,stop_with_busy_decoder,8))
# Two returns to the search before any SI decision, then the stop
$(eval $(call top_suite,TOP_STOP,test_top_stop_modes,top_stop_relock,stop_after_relocks,14))
# 4QAM-NR, stopped after 7.4 frames, enabled again and decoding again
$(eval $(call top_suite,TOP_STOP,test_top_stop_modes,top_stop_nr,stop_in_nr_stream_mc,18))
$(eval $(call top_suite,TOP_STOP,test_top_stop_modes,top_stop_nr_sc,stop_in_nr_stream_sc,18))

# ============================================================================
# Long streams outside CI
# ============================================================================
# make long-streams runs a TS grid slip and a DRAM stall absorbed without
# loss, streams of 12 and 13 frames, two stops that take apart the failing
# stop of top_stop_decoder, and a stop while packets flow, 20 frames. They
# are taken out of SUITES for their length.
LONG_CASES :=
$(eval $(call top_suite,LONG_CASES,test_top_ts_grid,top_ts_grid_slip,ts_grid_slip,12))
$(eval $(call top_suite,LONG_CASES,test_top_stall,top_stall_lossless,axi_stall_without_loss,13))
$(eval $(call top_suite,LONG_CASES,test_top_stop,top_stop_eq,stop_in_equalizer_work,8))
$(eval $(call top_suite,LONG_CASES,test_top_stop,top_stop_readout,stop_in_readout,8))
$(eval $(call top_suite,LONG_CASES,test_top_long,top_stop_packets,stop_after_packets,20))
SUITES := $(filter-out $(LONG_CASES),$(SUITES))
$(foreach s,$(LONG_CASES),$(eval $(call sim_compiled,$(s))))

.PHONY: long-streams
long-streams: $(foreach s,$(LONG_CASES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(LONG_CASES)

# ============================================================================
# Variant streams outside CI
# ============================================================================
# make variants runs the streams that repeat the channel and checks of a CI
# stream with another iteration count, input level, constellation, header
# mode, field value or DRAM model. They are taken out of SUITES for CI time
# and run before a release.
VARIANT_CASES := top_doppler_fast top_sc_pn945_one top_sc_pn420_two top_echo945 \
  top_realtime_limit top_newuser_low top_modes_qam32_reset top_echo_qam32_two_iter \
  top_echo_nr_two_iter top_echo top_echo_modes_pn945 top_dram_axiram top_mode_change
SUITES := $(filter-out $(VARIANT_CASES),$(SUITES))
$(foreach s,$(VARIANT_CASES),$(eval $(call sim_compiled,$(s))))

.PHONY: variants
variants: $(foreach s,$(VARIANT_CASES),$(BUILD)/sim/$(s)/results.xml)
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known dv/known_failures.txt $(VARIANT_CASES)

# ============================================================================
# Decoding threshold and lock near it, outside CI
# ============================================================================
# make threshold finds each mode's threshold in the floating-point chain,
# then plays every mode from +150 kHz at 1 dB above it, where lock within 30
# frames and every codeword must pass. The bracket runs at other margins
# measure the design's own threshold and gate nothing. Each mode brackets
# on the side where its case at 1 dB fell.
THRESHOLD_MODES   := mc_4qam_04_pn945 mc_16qam_06_pn420 mc_64qam_08_pn420 sc_4qam_04_pn945
THRESHOLD_BRACKET_mc_4qam_04_pn945  ?= plus_1_50 plus_2_00 plus_3_00
THRESHOLD_BRACKET_mc_16qam_06_pn420 ?= plus_0_00 plus_0_50
THRESHOLD_BRACKET_mc_64qam_08_pn420 ?= plus_0_00 plus_0_50
THRESHOLD_BRACKET_sc_4qam_04_pn945  ?= plus_0_00 plus_0_50

define top_threshold_case
$(1)_TOP          := dld_tb
$(1)_IMAGE        := top
$(1)_MODULE       := test_top_threshold
$(1)_FILTER       := \.$(1)\Z
$(1)_DIR          := dv/top
$(1)_OPTS          = +sample_dir=$(BUILD)/sim/$(1) +record_dir=$(BUILD)/sim/$(1) \
                     +max_cycles=17000000
$(1)_SEED         := 1
$(1)_TIMEOUT      := 3600
$(1)_PERIOD_PS    := 1653
$(BUILD)/sim/$(1)/results.xml: $(BUILD)/threshold/float.txt
endef

THRESHOLD_CASES := $(foreach m,$(THRESHOLD_MODES),threshold_$(m)_plus_1_00)
THRESHOLD_RUNS  := $(foreach m,$(THRESHOLD_MODES),\
  $(foreach b,$(THRESHOLD_BRACKET_$(m)),threshold_$(m)_$(b)))
$(foreach s,$(THRESHOLD_CASES) $(THRESHOLD_RUNS),\
  $(eval $(call top_threshold_case,$(s)))$(eval $(call sim_compiled,$(s))))

$(BUILD)/threshold/float.txt: dv/model/threshold.py $(wildcard dv/model/dld_model/*.py)
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/threshold.py --out $@ | tee $(BUILD)/threshold/float.log

.PHONY: threshold
threshold: $(foreach s,$(THRESHOLD_CASES) $(THRESHOLD_RUNS),$(BUILD)/sim/$(s)/results.xml)
	@cat $(BUILD)/threshold/float.txt
	@for s in $(THRESHOLD_CASES) $(THRESHOLD_RUNS); do \
	  if [ -f $(BUILD)/sim/$$s/threshold.txt ]; then cat $(BUILD)/sim/$$s/threshold.txt; \
	  else echo "$$s: no figure"; fi; done
	$(PYTHON) dv/report.py --build $(BUILD)/sim --known /dev/null $(THRESHOLD_CASES)

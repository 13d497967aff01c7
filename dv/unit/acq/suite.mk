$(eval $(call sim_image,acq,dv/unit/acq/files.f,dld_acq_tb,+define+DLD_IMMEDIATE_CHECKS))

# Five suites on one image, so that make -j runs the long lock tests side by
# side: $(call acq_suite,SUITE,TESTS), TESTS a regular expression of names
define acq_suite
SUITES           += $(1)
$(1)_TOP         := dld_acq_tb
$(1)_IMAGE       := acq
$(1)_FILES       := dv/unit/acq/files.f
$(1)_MODULE      := test_acq
$(1)_FILTER      := \.($(2))\Z
$(1)_DIR         := dv/unit/acq
$(1)_SEED        := 31
$(1)_TIMEOUT     := 2400
$(1)_PERIOD_PS   := 1654
endef

$(eval $(call acq_suite,acq,table_readback|pn420_lock_plus_150khz|pn420_carrier_at_sync|pn420_phase_step_after_lock|pn420_lock_minus_120khz|agc_hold_over_headers))
$(eval $(call acq_suite,acq_pn595,pn595_lock_plus_150khz|pn595_lock))
$(eval $(call acq_suite,acq_pn945,pn945_lock_plus_150khz|pn945_auto_search))
$(eval $(call acq_suite,acq_events,pn420_lock_input_levels|sync_loss|alias_with_echo|front_end_loss|sample_gap_restarts_search))
$(eval $(call acq_suite,acq_stop,stop_in_ring_sample_cycle))
$(eval $(call acq_suite,acq_echo,pn945_echo_first_path|pn945_echo_first_path_in_search|pn945_echo_ghost_rejected|pn945_ghost_before_direct|pn420_echo_first_path|pn945_echo_gain_falls|pn945_echo_gain_rises))

# The concurrent form of the checker runs on an image of its own, in the
# slower form, over the one test that raises every property's antecedent
$(eval $(call sim_image,acq_sva,dv/unit/acq/files.f,dld_acq_tb,))
$(eval $(call acq_suite,acq_sva,front_end_loss))
acq_sva_IMAGE    := acq_sva

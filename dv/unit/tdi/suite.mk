# Compiled in the fast form, with the checkers' clocked immediate form
$(eval $(call sim_image,tdi,dv/unit/tdi/files.f,dld_tdi_tb,+define+DLD_IMMEDIATE_CHECKS))

SUITES       += tdi
tdi_TOP      := dld_tdi_tb
tdi_IMAGE    := tdi
tdi_FILES    := dv/unit/tdi/files.f
tdi_MODULE   := test_tdi
tdi_DIR      := dv/unit/tdi
tdi_SEED     := 1
tdi_TIMEOUT  := 1500
tdi_PERIOD_PS := 2000

# The small build fixes M at 240, where every ring is filled to two bursts of
# its end, so this suite runs the one long test.
$(eval $(call sim_image,tdi_small,dv/unit/tdi/files.f,dld_tdi_tb,-GSMALL=1 +define+DLD_IMMEDIATE_CHECKS))

SUITES             += tdi_small
tdi_small_TOP      := dld_tdi_tb
tdi_small_IMAGE    := tdi_small
tdi_small_FILES    := dv/unit/tdi/files.f
tdi_small_MODULE   := test_tdi_small
tdi_small_DIR      := dv/unit/tdi
tdi_small_SEED     := 1
tdi_small_TIMEOUT  := 1800
tdi_small_PERIOD_PS := 2000

# The concurrent form of the checkers runs on an image of its own, in the
# slower form, over the tests that between them raise every property's
# antecedent: DRAM stalls, output backpressure, a drain, the hung state and
# a stop. order_m2 adds branches that spill to DRAM for the visit checker.
$(eval $(call sim_image,tdi_sva,dv/unit/tdi/files.f,dld_tdi_tb,))

SUITES          += tdi_sva
tdi_sva_TOP     := dld_tdi_tb
tdi_sva_IMAGE   := tdi_sva
tdi_sva_FILES   := dv/unit/tdi/files.f
tdi_sva_MODULE  := test_tdi
tdi_sva_FILTER  := \.(order_m1|order_m2|dram_never_answers|enable_cleared_drains)\Z
tdi_sva_DIR     := dv/unit/tdi
tdi_sva_SEED    := 1
tdi_sva_TIMEOUT := 900
tdi_sva_PERIOD_PS := 2000

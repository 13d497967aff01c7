SUITES       += ldpc
ldpc_TOP     := dld_ldpc
ldpc_IMAGE   := ldpc
ldpc_FILES   := dv/unit/ldpc/files.f
ldpc_MODULE  := test_ldpc,test_ldpc_budget
ldpc_DIR     := dv/unit/ldpc
ldpc_SEED    := 1
ldpc_TIMEOUT := 1800

# The decoder runs at the lane count of the builds' file lists, so the
# real-time test measures the shipped builds. Both builds take one count.
ldpc_LANES   := $(sort $(shell sed -n 's/^+define+DLD_LDPC_LANES=//p' rtl/dld_large.f rtl/dld_small.f))
ldpc_OPTS    := -GLANES=$(ldpc_LANES)

ifneq ($(words $(ldpc_LANES)),1)
$(error the builds name LDPC lane counts '$(ldpc_LANES)', and the ldpc suite runs exactly one)
endif

# Compiled in the fast form, with the checkers' clocked immediate form
$(eval $(call sim_image,ldpc,dv/unit/ldpc/files.f,dld_ldpc,$(ldpc_OPTS) +define+DLD_IMMEDIATE_CHECKS))

# The concurrent form of the checkers runs on an image of its own, in the
# slower form, over the tests that between them raise every property's
# antecedent: reset, output stall, failed and refused words, the real-time
# abort, the stop and table reads.
$(eval $(call sim_image,ldpc_sva,dv/unit/ldpc/files.f,dld_ldpc,$(ldpc_OPTS)))

SUITES           += ldpc_sva
ldpc_sva_TOP     := dld_ldpc
ldpc_sva_IMAGE   := ldpc_sva
ldpc_sva_FILES   := dv/unit/ldpc/files.f
ldpc_sva_MODULE  := test_ldpc
ldpc_sva_FILTER  := \.(table_readback|output_stall_holds_decoder|rt_abort|table_limits_refused|stop_drops_codewords)\Z
ldpc_sva_DIR     := dv/unit/ldpc
ldpc_sva_SEED    := 1
ldpc_sva_TIMEOUT := 900

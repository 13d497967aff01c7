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

# Compiled, in the slower form that the checker's concurrent assertions take
$(eval $(call sim_image,ldpc,dv/unit/ldpc/files.f,dld_ldpc,$(ldpc_OPTS)))

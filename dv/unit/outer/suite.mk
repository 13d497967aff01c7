# Compiled, in the slower form that the checker's concurrent assertions take
$(eval $(call sim_image,outer,dv/unit/outer/files.f,dld_outer,))

SUITES        += outer
outer_TOP     := dld_outer
outer_IMAGE   := outer
outer_FILES   := dv/unit/outer/files.f
outer_MODULE  := test_outer
outer_DIR     := dv/unit/outer
outer_TIMEOUT := 1200

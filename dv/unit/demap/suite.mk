# Compiled, in the slower form that the checker's concurrent assertions take
$(eval $(call sim_image,demap,dv/unit/demap/files.f,dld_demap,))
$(eval $(call sim_image,demap_small,dv/unit/demap/files.f,dld_demap,-GSMALL=1))

SUITES        += demap
demap_TOP     := dld_demap
demap_IMAGE   := demap
demap_FILES   := dv/unit/demap/files.f
demap_MODULE  := test_demap
demap_DIR     := dv/unit/demap
demap_SEED    := 13
demap_TIMEOUT := 600

SUITES              += demap_small
demap_small_TOP     := dld_demap
demap_small_IMAGE   := demap_small
demap_small_FILES   := dv/unit/demap/files.f
demap_small_MODULE  := test_demap
demap_small_OPTS    := -GSMALL=1
demap_small_DIR     := dv/unit/demap
demap_small_SEED    := 13
demap_small_TIMEOUT := 600

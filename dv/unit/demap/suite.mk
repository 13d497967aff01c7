SUITES        += demap
demap_TOP     := dld_demap
demap_FILES   := dv/unit/demap/files.f
demap_MODULE  := test_demap
demap_DIR     := dv/unit/demap
demap_SEED    := 13
demap_TIMEOUT := 600

SUITES              += demap_small
demap_small_TOP     := dld_demap
demap_small_FILES   := dv/unit/demap/files.f
demap_small_MODULE  := test_demap
demap_small_DIR     := dv/unit/demap
demap_small_OPTS    := -GSMALL=1
demap_small_SEED    := 13
demap_small_TIMEOUT := 600

SUITES        += demap
demap_TOP     := dld_demap
demap_FILES   := dv/unit/demap/files.f
demap_MODULE  := test_demap
demap_DIR     := dv/unit/demap
demap_SEED    := 13
demap_TIMEOUT := 600

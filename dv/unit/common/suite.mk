SUITES         += common
common_TOP     := dld_fifo
common_FILES   := dv/unit/common/files.f
common_MODULE  := test_fifo
common_DIR     := dv/unit/common
common_OPTS    := -GWIDTH=8 -GDEPTH=4

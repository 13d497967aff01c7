SUITES           += ctrl ctrl_small
ctrl_TOP         := dld_ctrl
ctrl_FILES       := dv/unit/ctrl/files.f
ctrl_MODULE      := test_ctrl
ctrl_DIR         := dv/unit/ctrl
ctrl_small_TOP    := dld_ctrl
ctrl_small_FILES  := dv/unit/ctrl/files.f
ctrl_small_MODULE := test_ctrl
ctrl_small_DIR    := dv/unit/ctrl
ctrl_small_OPTS   := -GSMALL=1

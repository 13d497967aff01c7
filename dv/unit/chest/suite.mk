$(eval $(call sim_image,chest,dv/unit/chest/files.f,dld_chest,))

SUITES        += chest
chest_TOP     := dld_chest
chest_IMAGE   := chest
chest_FILES   := dv/unit/chest/files.f
chest_MODULE  := test_chest
chest_DIR     := dv/unit/chest
chest_SEED    := 3
chest_TIMEOUT := 1800
chest_OPTS    := --two-state=random:7 --two-state-module dld_chest +verilator+rand+reset+2

SUITES             += chest_span
chest_span_TOP     := dld_chest
chest_span_IMAGE   := chest
chest_span_FILES   := dv/unit/chest/files.f
chest_span_MODULE  := test_chest_span
chest_span_DIR     := dv/unit/chest
chest_span_SEED    := 3
chest_span_TIMEOUT := 1800
chest_span_OPTS    := --two-state=random:7 --two-state-module dld_chest +verilator+rand+reset+2

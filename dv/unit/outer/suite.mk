SUITES        += outer
outer_TOP     := dld_outer
outer_FILES   := dv/unit/outer/files.f
outer_MODULE  := test_outer
outer_DIR     := dv/unit/outer
outer_TIMEOUT := 1200

SUITES        += fring
fring_TOP     := dld_fring
fring_FILES   := dv/unit/fring/files.f
fring_MODULE  := test_fring
fring_DIR     := dv/unit/fring
fring_SEED    := 11
fring_TIMEOUT := 900

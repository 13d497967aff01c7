SUITES     += rx
rx_TOP     := dld_rx_tb
rx_FILES   := dv/unit/rx/files.f
rx_MODULE  := test_rx
rx_DIR     := dv/unit/rx
rx_SEED    := 41
rx_TIMEOUT := 4800

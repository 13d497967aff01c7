$(eval $(call sim_image,rx,dv/unit/rx/files.f,dld_rx_tb,+define+DLD_IMMEDIATE_CHECKS))

SUITES     += rx
rx_TOP     := dld_rx_tb
rx_IMAGE   := rx
rx_FILES   := dv/unit/rx/files.f
rx_MODULE  := test_rx
rx_DIR     := dv/unit/rx
rx_SEED    := 41
rx_TIMEOUT := 4800
rx_PERIOD_PS := 1654

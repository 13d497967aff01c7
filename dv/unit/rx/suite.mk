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

# The restart tests at 0 ppm and at +-100 ppm run as two suites of one module
SUITES                  += rx_restart rx_restart_ppm
rx_restart_TOP          := dld_rx_tb
rx_restart_IMAGE        := rx
rx_restart_FILES        := dv/unit/rx/files.f
rx_restart_MODULE       := test_rx_restart
rx_restart_FILTER       := \.restart_phase_[0-3]\Z
rx_restart_DIR          := dv/unit/rx
rx_restart_SEED         := 43
rx_restart_TIMEOUT      := 2400
rx_restart_PERIOD_PS    := 1654
rx_restart_ppm_TOP      := dld_rx_tb
rx_restart_ppm_IMAGE    := rx
rx_restart_ppm_FILES    := dv/unit/rx/files.f
rx_restart_ppm_MODULE   := test_rx_restart
rx_restart_ppm_FILTER   := \.restart_phase_[0-3]_(fast|slow)\Z
rx_restart_ppm_DIR      := dv/unit/rx
rx_restart_ppm_SEED     := 43
rx_restart_ppm_TIMEOUT  := 4800
rx_restart_ppm_PERIOD_PS := 1654

$(eval $(call sim_image,acq,dv/unit/acq/files.f,dld_acq,))

SUITES      += acq
acq_TOP     := dld_acq
acq_IMAGE   := acq
acq_FILES   := dv/unit/acq/files.f
acq_MODULE  := test_acq
acq_DIR     := dv/unit/acq
acq_SEED    := 31
acq_TIMEOUT := 4800
acq_PERIOD_PS := 1654

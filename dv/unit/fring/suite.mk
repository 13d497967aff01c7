# Compiled, in the slower form that the checker's concurrent assertions take
$(eval $(call sim_image,fring,dv/unit/fring/files.f,dld_fring,))

SUITES        += fring
fring_TOP     := dld_fring
fring_IMAGE   := fring
fring_FILES   := dv/unit/fring/files.f
fring_MODULE  := test_fring
fring_DIR     := dv/unit/fring
fring_SEED    := 11
fring_TIMEOUT := 900

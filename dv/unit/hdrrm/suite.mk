$(eval $(call sim_image,hdrrm,dv/unit/hdrrm/files.f,dld_hdrrm,))

SUITES        += hdrrm
hdrrm_TOP     := dld_hdrrm
hdrrm_IMAGE   := hdrrm
hdrrm_FILES   := dv/unit/hdrrm/files.f
hdrrm_MODULE  := test_hdrrm
hdrrm_DIR     := dv/unit/hdrrm
hdrrm_SEED    := 5
hdrrm_TIMEOUT := 900
hdrrm_OPTS    := --two-state=random:7 --two-state-module dld_hdrrm +verilator+rand+reset+2

SUITES       += tdi
tdi_TOP      := dld_tdi_tb
tdi_FILES    := dv/unit/tdi/files.f
tdi_MODULE   := test_tdi
tdi_DIR      := dv/unit/tdi
tdi_SEED     := 1
tdi_TIMEOUT  := 1500

$(eval $(call sim_image,tdi,dv/unit/tdi/files.f,dld_tdi_tb,))

SUITES       += tdi
tdi_TOP      := dld_tdi_tb
tdi_IMAGE    := tdi
tdi_FILES    := dv/unit/tdi/files.f
tdi_MODULE   := test_tdi
tdi_DIR      := dv/unit/tdi
tdi_SEED     := 1
tdi_TIMEOUT  := 1500
tdi_PERIOD_PS := 2000

# The small build fixes M at 240, where every ring is filled to two bursts of
# its end, so this suite runs the one long test.
$(eval $(call sim_image,tdi_small,dv/unit/tdi/files.f,dld_tdi_tb,-GSMALL=1))

SUITES             += tdi_small
tdi_small_TOP      := dld_tdi_tb
tdi_small_IMAGE    := tdi_small
tdi_small_FILES    := dv/unit/tdi/files.f
tdi_small_MODULE   := test_tdi_small
tdi_small_DIR      := dv/unit/tdi
tdi_small_SEED     := 1
tdi_small_TIMEOUT  := 1800
tdi_small_PERIOD_PS := 2000

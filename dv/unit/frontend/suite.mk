SUITES           += frontend
frontend_TOP     := dld_frontend
frontend_FILES   := dv/unit/frontend/files.f
frontend_MODULE  := test_frontend
frontend_DIR     := dv/unit/frontend
frontend_SEED    := 21
frontend_TIMEOUT := 1200
frontend_PERIOD_PS := 1654

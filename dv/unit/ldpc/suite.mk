SUITES       += ldpc
ldpc_TOP     := dld_ldpc
ldpc_FILES   := dv/unit/ldpc/files.f
ldpc_MODULE  := test_ldpc
ldpc_DIR     := dv/unit/ldpc
ldpc_SEED    := 1
ldpc_TIMEOUT := 1800

SUITES       += eq
eq_TOP       := tb_eq_fdi
eq_FILES     := dv/unit/eq/files.f
eq_MODULE    := test_eq
eq_DIR       := dv/unit/eq
eq_SEED      := 11
eq_TIMEOUT   := 900

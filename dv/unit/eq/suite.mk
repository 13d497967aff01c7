$(eval $(call sim_image,eq,dv/unit/eq/files.f,tb_eq_fdi,))

SUITES     += eq
eq_TOP     := tb_eq_fdi
eq_IMAGE   := eq
eq_FILES   := dv/unit/eq/files.f
eq_MODULE  := test_eq
eq_DIR     := dv/unit/eq
eq_SEED    := 11
eq_TIMEOUT := 900

SUITES        += eq_sc
eq_sc_TOP     := tb_eq_fdi
eq_sc_IMAGE   := eq
eq_sc_FILES   := dv/unit/eq/files.f
eq_sc_MODULE  := test_eq_sc
eq_sc_DIR     := dv/unit/eq
eq_sc_SEED    := 12
eq_sc_TIMEOUT := 900

SUITES           += eq_rules
eq_rules_TOP     := tb_eq_fdi
eq_rules_IMAGE   := eq
eq_rules_FILES   := dv/unit/eq/files.f
eq_rules_MODULE  := test_eq_rules
eq_rules_DIR     := dv/unit/eq
eq_rules_SEED    := 13
eq_rules_TIMEOUT := 900

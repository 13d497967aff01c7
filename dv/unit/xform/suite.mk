SUITES         += xform
xform_TOP      := dld_xf_engine
xform_FILES    := dv/unit/xform/files.f
xform_MODULE   := test_xform
xform_DIR      := dv/unit/xform
xform_TIMEOUT  := 1200

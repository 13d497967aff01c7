$(eval $(call sim_image,xform,dv/unit/xform/files.f,dld_xf_engine,))

SUITES        += xform
xform_TOP     := dld_xf_engine
xform_IMAGE   := xform
xform_FILES   := dv/unit/xform/files.f
xform_MODULE  := test_xform
xform_DIR     := dv/unit/xform
xform_TIMEOUT := 1200

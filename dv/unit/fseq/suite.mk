$(eval $(call sim_image,fseq,dv/unit/fseq/files.f,dld_xform,))
$(eval $(call sim_image,fseq_small,dv/unit/fseq/files.f,dld_xform,-GSMALL=1))

SUITES        += fseq
fseq_TOP      := dld_xform
fseq_IMAGE    := fseq
fseq_FILES    := dv/unit/fseq/files.f
fseq_MODULE   := test_fseq
fseq_DIR      := dv/unit/fseq
fseq_TIMEOUT  := 1800

SUITES              += fseq_small
fseq_small_TOP      := dld_xform
fseq_small_IMAGE    := fseq_small
fseq_small_FILES    := dv/unit/fseq/files.f
fseq_small_MODULE   := test_fseq_small
fseq_small_DIR      := dv/unit/fseq
fseq_small_OPTS     := -GSMALL=1
fseq_small_TIMEOUT  := 900

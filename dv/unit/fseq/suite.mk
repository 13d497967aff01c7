$(eval $(call sim_image,fseq,dv/unit/fseq/files.f,dld_xform,+define+DLD_IMMEDIATE_CHECKS))
$(eval $(call sim_image,fseq_small,dv/unit/fseq/files.f,dld_xform,+define+DLD_IMMEDIATE_CHECKS -GSMALL=1))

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

# The concurrent form of the sequencer, engine and pass checkers runs on an
# image of its own, in the slower form, over enable_cleared, which raises the
# antecedent of every property that any test of the suite raises
$(eval $(call sim_image,fseq_sva,dv/unit/fseq/files.f,dld_xform,))

SUITES            += fseq_sva
fseq_sva_TOP      := dld_xform
fseq_sva_IMAGE    := fseq_sva
fseq_sva_FILES    := dv/unit/fseq/files.f
fseq_sva_MODULE   := test_fseq
fseq_sva_FILTER   := \.enable_cleared\Z
fseq_sva_DIR      := dv/unit/fseq
fseq_sva_TIMEOUT  := 900

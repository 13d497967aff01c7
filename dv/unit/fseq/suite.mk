SUITES        += fseq
fseq_TOP      := dld_xform
fseq_FILES    := dv/unit/fseq/files.f
fseq_MODULE   := test_fseq
fseq_DIR      := dv/unit/fseq
fseq_TIMEOUT  := 1800

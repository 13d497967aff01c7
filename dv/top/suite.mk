SUITES       += top
top_TOP      := dld_tb
top_FILES    := dv/top/files.f
top_MODULE   := test_top
top_DIR      := dv/top
top_OPTS      = +sample_dir=$(BUILD)/sim/top +record_dir=$(BUILD)/sim/top +max_cycles=40000000
top_SEED     := 1
top_TIMEOUT  := 3000

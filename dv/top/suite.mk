SUITES            += top
top_TOP           := dld_tb
top_FILES         := dv/top/files.f
top_MODULE        := test_top
top_DIR           := dv/top
top_OPTS           = +sample_dir=$(BUILD)/sim/top +record_dir=$(BUILD)/sim/top +max_cycles=8000000
top_SEED          := 1
top_TIMEOUT       := 3000

# Stream tests of many frames, run by make test-top_long and not by make test
top_long_TOP      := dld_tb
top_long_FILES    := dv/top/files.f
top_long_MODULE   := test_top_long
top_long_DIR      := dv/top
top_long_OPTS      = +sample_dir=$(BUILD)/sim/top_long +record_dir=$(BUILD)/sim/top_long \
                     +max_cycles=200000000
top_long_SEED     := 1
top_long_TIMEOUT  := 36000
$(eval $(call sim_suite,top_long))

SUITES               += top_newuser
top_newuser_TOP      := dld_tb
top_newuser_FILES    := dv/top/files.f
top_newuser_MODULE   := test_top_newuser
top_newuser_DIR      := dv/top
top_newuser_OPTS      = +sample_dir=$(BUILD)/sim/top_newuser +record_dir=$(BUILD)/sim/top_newuser \
                        +max_cycles=20000000
top_newuser_SEED     := 1
top_newuser_TIMEOUT  := 7200

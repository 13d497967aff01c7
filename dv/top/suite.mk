# Both top-level suites run on one compiled image of the harness
$(eval $(call sim_image,top,dv/top/files.f,dld_tb,,dv/top/public.vlt,dv/tb/dld_tb_clocks.c))

SUITES            += top
top_TOP           := dld_tb
top_IMAGE         := top
top_MODULE        := test_top
top_DIR           := dv/top
top_OPTS           = +sample_dir=$(BUILD)/sim/top +record_dir=$(BUILD)/sim/top +max_cycles=8000000
top_SEED          := 1
top_TIMEOUT       := 3000

# Stream tests of many frames, run by make test-top_long and not by make test
top_long_TOP      := dld_tb
top_long_IMAGE    := top
top_long_MODULE   := test_top_long
top_long_DIR      := dv/top
top_long_OPTS      = +sample_dir=$(BUILD)/sim/top_long +record_dir=$(BUILD)/sim/top_long \
                     +max_cycles=200000000
top_long_SEED     := 1
top_long_TIMEOUT  := 36000
$(eval $(call sim_compiled,top_long))

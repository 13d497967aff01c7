rtl/common/dld_pkg.sv
rtl/common/dld_mem_pkg.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/dld_macro_sp_model.sv
rtl/common/dld_macro_rf_model.sv
rtl/common/dld_ram_sp_tiles.sv
rtl/common/dld_ram_1r1w_tiles.sv
rtl/common/dld_ram_sp.sv
rtl/common/dld_ram_1r1w.sv
rtl/common/dld_ram_1r1w_mask.sv
rtl/common/dld_ram_1r1w_pack.sv
rtl/common/dld_sync.sv
rtl/common/dld_rst_sync.sv
rtl/common/dld_fifo.sv
rtl/common/dld_phasor.sv

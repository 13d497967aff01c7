rtl/common/dld_pkg.sv
rtl/common/dld_ram_sp.sv
rtl/common/dld_ram_1r1w.sv
rtl/common/dld_sync.sv
rtl/common/dld_rst_sync.sv
rtl/common/dld_fifo.sv

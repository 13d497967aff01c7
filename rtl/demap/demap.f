rtl/demap/dld_demap_qam32.sv
rtl/demap/dld_demap_llr.sv
rtl/demap/dld_demap_nr.sv
rtl/demap/dld_demap.sv

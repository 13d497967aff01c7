rtl/demap/dld_demap_llr.sv
rtl/demap/dld_demap.sv

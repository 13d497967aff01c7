rtl/fdi/dld_fdi.sv

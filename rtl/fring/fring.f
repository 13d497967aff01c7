rtl/fring/dld_fring.sv

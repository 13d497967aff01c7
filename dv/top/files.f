-f rtl/dld_large.f
dv/tb/dld_tb.sv

rtl/outer/dld_outer_pkg.sv
rtl/outer/dld_outer_syn.sv
rtl/outer/dld_outer_chien.sv
rtl/outer/dld_outer_pkt.sv
rtl/outer/dld_outer_tsout.sv
rtl/outer/dld_outer.sv

rtl/eq/dld_eq_mul.sv
rtl/eq/dld_eq_recip.sv
rtl/eq/dld_eq_mmse.sv
rtl/eq/dld_eq_si.sv
rtl/eq/dld_eq_mer.sv
rtl/eq/dld_eq_slice.sv
rtl/eq/dld_eq_rmw.sv
rtl/eq/dld_eq_sc.sv
rtl/eq/dld_eq_hstore.sv
rtl/eq/dld_eq_frame.sv
rtl/eq/dld_eq.sv

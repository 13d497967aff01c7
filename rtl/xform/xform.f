rtl/xform/dld_xf_const_pkg.sv
rtl/xform/dld_xform_pkg.sv
rtl/xform/dld_xf_cmul.sv
rtl/xform/dld_xf_dft_odd.sv
rtl/xform/dld_xf_dft4.sv
rtl/xform/dld_xf_dft5.sv
rtl/xform/dld_xf_dft7.sv
rtl/xform/dld_xf_dft9_15.sv
rtl/xform/dld_xf_pass.sv
rtl/xform/dld_xf_engine.sv
rtl/xform/dld_xf_fseq.sv
rtl/xform/dld_xf_mux.sv
rtl/xform/dld_xform.sv

rtl/hdrrm/dld_hdrrm_pkg.sv
rtl/hdrrm/dld_hdrrm_hdr.sv
rtl/hdrrm/dld_hdrrm_echo.sv
rtl/hdrrm/dld_hdrrm_iter.sv
rtl/hdrrm/dld_hdrrm_rot.sv
rtl/hdrrm/dld_hdrrm.sv

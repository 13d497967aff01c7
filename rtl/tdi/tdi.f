rtl/tdi/dld_tdi_pkg.sv
rtl/tdi/dld_tdi_branches.sv
rtl/tdi/dld_tdi_wr.sv
rtl/tdi/dld_tdi_rd.sv
rtl/tdi/dld_tdi_age.sv
rtl/tdi/dld_tdi_watch.sv
rtl/tdi/dld_tdi_tag.sv
rtl/tdi/dld_tdi_visit.sv
rtl/tdi/dld_tdi_ctrl.sv
rtl/tdi/dld_tdi_buf.sv
rtl/tdi/dld_tdi.sv

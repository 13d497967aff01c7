rtl/chest/dld_chest_pkg.sv
rtl/chest/dld_chest_hdr.sv
rtl/chest/dld_chest_corr.sv
rtl/chest/dld_chest_cancel.sv
rtl/chest/dld_chest_track.sv
rtl/chest/dld_chest_snr.sv
rtl/chest/dld_chest_noise.sv
rtl/chest/dld_chest_feed.sv
rtl/chest/dld_chest_win.sv
rtl/chest/dld_chest.sv

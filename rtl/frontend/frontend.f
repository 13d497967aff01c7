rtl/frontend/dld_fe_cdc.sv
rtl/frontend/dld_fe_agc.sv
rtl/frontend/dld_fe_halfband.sv
rtl/frontend/dld_fe_farrow.sv
rtl/frontend/dld_fe_sin_rom.sv
rtl/frontend/dld_fe_nco.sv
rtl/frontend/dld_fe_rrc_coef.sv
rtl/frontend/dld_fe_rrc.sv
rtl/frontend/dld_frontend.sv

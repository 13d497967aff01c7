rtl/acq/dld_acq_cordic.sv
rtl/acq/dld_acq_carrier.sv
rtl/acq/dld_acq_corr.sv
rtl/acq/dld_acq_floor.sv
rtl/acq/dld_acq_path.sv
rtl/acq/dld_acq_sync.sv
rtl/acq/dld_acq_burst.sv
rtl/acq/dld_acq_timing.sv
rtl/acq/dld_acq.sv

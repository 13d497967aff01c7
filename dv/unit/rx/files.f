-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/acq/acq.f
dv/checkers/dld_frontend_checker.sv
dv/checkers/dld_fe_cdc_checker.sv
dv/checkers/dld_frontend_bind.sv
dv/checkers/dld_acq_checker.sv
dv/checkers/dld_acq_path_checker.sv
dv/checkers/dld_acq_corr_checker.sv
dv/checkers/dld_acq_bind.sv
dv/unit/rx/dld_rx_tb.sv

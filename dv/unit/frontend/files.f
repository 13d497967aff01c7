-f rtl/common/common.f
-f rtl/frontend/frontend.f
dv/checkers/dld_frontend_checker.sv
dv/checkers/dld_fe_cdc_checker.sv
dv/checkers/dld_frontend_bind.sv

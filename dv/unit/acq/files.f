-f rtl/common/common.f
-f rtl/acq/acq.f
dv/checkers/dld_acq_checker.sv
dv/checkers/dld_acq_path_checker.sv
dv/checkers/dld_acq_corr_checker.sv
dv/checkers/dld_acq_bind.sv
dv/unit/acq/dld_acq_tb.sv

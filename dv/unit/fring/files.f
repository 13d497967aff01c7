-f rtl/common/common.f
-f rtl/fring/fring.f
dv/checkers/dld_fring_checker.sv
dv/checkers/dld_fring_bind.sv

-f rtl/common/common.f
-f rtl/hdrrm/hdrrm.f
dv/checkers/dld_hdrrm_checker.sv
dv/checkers/dld_hdrrm_bind.sv

-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
dv/checkers/dld_ctrl_checker.sv
dv/checkers/dld_ctrl_bind.sv

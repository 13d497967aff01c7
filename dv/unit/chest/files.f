-f rtl/common/common.f
-f rtl/chest/chest.f
dv/checkers/dld_chest_checker.sv
dv/checkers/dld_chest_bind.sv

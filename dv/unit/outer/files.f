-f rtl/common/common.f
-f rtl/outer/outer.f
dv/checkers/dld_outer_checker.sv
dv/checkers/dld_outer_bind.sv

-f rtl/common/common.f
-f rtl/demap/demap.f
dv/checkers/dld_demap_checker.sv
dv/checkers/dld_demap_bind.sv

-f rtl/common/common.f
-f rtl/eq/eq.f
-f rtl/fdi/fdi.f
dv/checkers/dld_eq_checker.sv
dv/checkers/dld_fdi_checker.sv
dv/checkers/dld_eq_recip_checker.sv
dv/checkers/dld_eq_bind.sv
dv/unit/eq/tb_eq_fdi.sv

-f rtl/common/common.f
-f rtl/xform/xform.f
dv/checkers/dld_xform_checker.sv
dv/checkers/dld_xform_engine_checker.sv
dv/checkers/dld_xform_pass_checker.sv
dv/checkers/dld_xform_bind.sv

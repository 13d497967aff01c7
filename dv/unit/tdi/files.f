-f rtl/common/common.f
-f rtl/tdi/tdi.f
dv/unit/tdi/dld_tdi_tb_delay.sv
dv/unit/tdi/dld_tdi_tb.sv
dv/checkers/dld_tdi_checker.sv
dv/checkers/dld_tdi_order_checker.sv
dv/checkers/dld_tdi_bind.sv
dv/checkers/dld_tdi_visit_checker.sv
dv/checkers/dld_tdi_visit_bind.sv

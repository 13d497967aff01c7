-f rtl/common/common.f
-f rtl/ldpc/ldpc.f
dv/checkers/dld_ldpc_checker.sv
dv/checkers/dld_ldpc_sched_checker.sv
dv/checkers/dld_ldpc_bind.sv

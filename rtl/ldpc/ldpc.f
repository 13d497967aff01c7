rtl/ldpc/dld_ldpc_pkg.sv
rtl/ldpc/dld_ldpc_rotate.sv
rtl/ldpc/dld_ldpc_sched.sv
rtl/ldpc/dld_ldpc_rows.sv
rtl/ldpc/dld_ldpc_table.sv
rtl/ldpc/dld_ldpc_input.sv
rtl/ldpc/dld_ldpc_read.sv
rtl/ldpc/dld_ldpc_write.sv
rtl/ldpc/dld_ldpc_ctrl.sv
rtl/ldpc/dld_ldpc_output.sv
rtl/ldpc/dld_ldpc.sv

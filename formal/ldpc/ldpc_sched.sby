# ============================================================================
# ldpc_sched.sby : hazard freedom of the LDPC layer scheduler
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang dld_pkg.sv dld_ldpc_pkg.sv dld_ldpc_sched.sv dld_ldpc_sched_formal.sv --top dld_ldpc_sched_formal
prep -top dld_ldpc_sched_formal

[files]
../../rtl/common/dld_pkg.sv
../../rtl/ldpc/dld_ldpc_pkg.sv
../../rtl/ldpc/dld_ldpc_sched.sv
dld_ldpc_sched_formal.sv

-f dv/unit/ldpc/files.f
dv/checkers/dld_ldpc_cover.sv
dv/checkers/dld_ldpc_cover_bind.sv

-f dv/unit/outer/files.f
dv/checkers/dld_outer_cover.sv
dv/checkers/dld_outer_cover_bind.sv

-f dv/unit/eq/files.f
dv/checkers/dld_eq_cover.sv
dv/checkers/dld_eq_cover_bind.sv

-f dv/unit/demap/files.f
dv/checkers/dld_demap_cover.sv
dv/checkers/dld_demap_cover_bind.sv

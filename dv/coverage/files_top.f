-f dv/top/files.f
dv/checkers/dld_top_cover.sv
dv/checkers/dld_top_cover_bind.sv

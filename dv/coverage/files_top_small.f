-f dv/top/files_small.f
dv/checkers/dld_top_cover.sv
dv/checkers/dld_top_cover_bind.sv

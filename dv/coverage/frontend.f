-f dv/unit/frontend/files.f
dv/checkers/dld_frontend_cover.sv
dv/checkers/dld_frontend_cover_bind.sv

-f dv/unit/tdi/files.f
dv/checkers/dld_tdi_cover.sv
dv/checkers/dld_tdi_cover_bind.sv

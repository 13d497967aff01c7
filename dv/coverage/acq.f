-f dv/unit/acq/files.f
dv/checkers/dld_acq_cover.sv
dv/checkers/dld_acq_cover_bind.sv

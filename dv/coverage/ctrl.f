-f dv/unit/ctrl/files.f
dv/checkers/dld_ctrl_cover.sv
dv/checkers/dld_ctrl_cover_bind.sv

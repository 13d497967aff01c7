-f dv/gate/macros.f
dv/gate/dld_gate_reset_tb.sv

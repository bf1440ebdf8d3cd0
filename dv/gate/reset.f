-f dv/gate/macros.f
dv/gate/tb_gate_reset.sv

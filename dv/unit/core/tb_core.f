-f dv/gate_stats/gw_gate_stats.f
dv/unit/core/tb_core.sv
dv/unit/core/tb_core_gates.sv

dv/unit/core/tb_core.sv
dv/unit/core/tb_core_gates.sv

dv/unit/core/tb_core.sv

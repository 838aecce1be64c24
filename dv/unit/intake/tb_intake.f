dv/unit/intake/tb_intake.sv

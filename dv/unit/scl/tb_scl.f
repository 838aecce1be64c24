dv/unit/scl/tb_scl.sv

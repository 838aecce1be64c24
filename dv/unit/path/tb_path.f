dv/unit/path/tb_path.sv

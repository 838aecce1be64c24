-f dv/unit/path/tb_path.f
formal/path/gw_path_check.sv
formal/path/gw_path_bind.sv

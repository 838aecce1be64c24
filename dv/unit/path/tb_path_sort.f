dv/unit/path/tb_path_sort.sv

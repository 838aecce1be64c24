formal/path/gw_path_sort_spec.sv
formal/path/gw_path_sort_formal.sv
dv/formal/tb_path_sort_lane.sv
dv/formal/tb_path_sort_formal.sv

dv/unit/host/tb_gw_host.sv

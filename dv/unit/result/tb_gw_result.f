dv/unit/result/tb_gw_result.sv

dv/unit/recovery/tb_recovery.sv

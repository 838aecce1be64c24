dv/unit/ram/tb_ram.sv

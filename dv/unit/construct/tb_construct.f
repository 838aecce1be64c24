dv/unit/construct/tb_construct.sv

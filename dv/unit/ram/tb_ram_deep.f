+define+GW_MACROS
+define+TB_RAM_DEEP
dv/gate/fakeram7_64x256.v
dv/gate/fakeram7_256x256.v
dv/unit/ram/tb_ram.sv
dv/unit/ram/tb_ram_probe.sv

+define+GW_MACROS
dv/gate/fakeregfile_32x46.v
dv/gate/fakeregfile_64x64.v
dv/gate/fakeregfile_128x64.v
dv/unit/intake/tb_intake.sv

+define+GW_MACROS
dv/unit/result/fakeregfile_32x46.sv
dv/unit/result/fakeregfile_64x64.sv
dv/unit/result/fakeregfile_128x64.sv
dv/unit/intake/tb_intake.sv

rtl/common/gr_mem_sp.sv
rtl/common/gr_mem_1r1w.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
dv/unit/mem/tb_mem_sp_check.sv
dv/unit/mem/tb_mem_1r1w_check.sv
dv/unit/mem/tb_mem.sv

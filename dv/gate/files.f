fakeram7_256x256.sv
fakeram7_128x64.sv
fakeregfile_128x64.sv
gsw_sram_model.sv

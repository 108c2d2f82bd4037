fakeram7_256x256.sv
fakeram_256x128.sv
fakeram_256x64.sv
fakeram7_256x32.sv
fakeram7_128x64.sv
fakeram_512x8.sv
gsw_sram_model.sv

--timescale 1ns/1ps
+incdir+..
+define+GSW_RAM_MACROS
-F ../../../rtl/gsw_pkg.f
-F ../../gate/files.f
tb_ram.sv

--timescale 1ns/1ps
+incdir+..
+incdir+.
+incdir+../../tests
-F ../../../rtl/gsw_pkg.f
-F ../../../rtl/port/files.f
gsw_dll_tb_pkg.sv
tb_dll_rx.sv
tb_dll_tx.sv

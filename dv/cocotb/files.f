--timescale 1ns/1ps
-F ../../rtl/gsw_top.f
tb_cocotb.sv

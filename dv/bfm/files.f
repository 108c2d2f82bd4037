--timescale 1ns/1ps
-F ../../rtl/gsw_pkg.f
+incdir+.
../tb/gsw_tb_pkg.sv
gsw_phy_model.sv
gsw_partner_bfm.sv
tb_bfm_loop.sv

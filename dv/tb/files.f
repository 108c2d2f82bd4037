--timescale 1ns/1ps
-F ../../rtl/gsw_top.f
+incdir+../bfm
+incdir+../tests
+incdir+.
gsw_tb_pkg.sv
-F ../model/files.f
-F ../formal/files.f
../bfm/gsw_phy_model.sv
../bfm/gsw_partner_bfm.sv
../bfm/gsw_axi_bfm.sv
tb_top.sv

+incdir+.
gsw_model_pkg.sv
gsw_link_monitor.sv
gsw_model_bind.sv

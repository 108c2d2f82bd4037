gsw_buf.sv
gsw_core.sv

gsw_port.sv

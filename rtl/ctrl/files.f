gsw_ctrl.sv

gsw_ctrl_pkg.sv
gsw_sync.sv
gsw_cfg_space.sv
gsw_aer.sv
gsw_err_msg.sv
gsw_acs.sv
gsw_dpc.sv
gsw_hotplug.sv
gsw_msi.sv
gsw_intx.sv
gsw_cfg_engine.sv
gsw_tlp_gen.sv
gsw_counter_bank.sv
gsw_mgmt_axi.sv
gsw_ctrl.sv

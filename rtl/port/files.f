gsw_port.sv
gsw_lcrc32.sv
gsw_dllp_rx.sv
gsw_ack_sched.sv
gsw_dl_rx.sv
gsw_fc_rx.sv
gsw_link_ctrl.sv
gsw_tl_pkg.sv
gsw_tl_route.sv
gsw_tl_rx_pkg.sv
gsw_tl_rx_out.sv
gsw_tl_rx.sv
gsw_tl_tx.sv
gsw_replay.sv
gsw_dl_tx_arb.sv
gsw_dl_tx.sv

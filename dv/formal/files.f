+incdir+.
gsw_fifo_props.sv
gsw_rr_arb_props.sv
gsw_fc_gate_props.sv
gsw_buf_free_props.sv
gsw_qm_order_track.sv
gsw_qm_order_props.sv
gsw_qm_barrier_props.sv
gsw_replay_props.sv
gsw_fv_bind.sv

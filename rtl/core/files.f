gsw_buf_pkg.sv
gsw_buf_first.sv
gsw_buf_rsp.sv
gsw_buf_ing.sv
gsw_buf_sched.sv
gsw_buf_free.sv
gsw_buf_banks.sv
gsw_buf_link.sv
gsw_hdr_store.sv
gsw_buf_acct.sv
gsw_buf_discard.sv
gsw_buf.sv
gsw_egr_pkg.sv
gsw_qm_order.sv
gsw_qm_queues.sv
gsw_qm_link.sv
gsw_qm_fin_part.sv
gsw_qm_fin.sv
gsw_qm.sv
gsw_fc_gate.sv
gsw_egr_sched.sv
gsw_egr_end.sv
gsw_egr_fetch.sv
gsw_egr_rec.sv
gsw_egr_read.sv
gsw_int_drain.sv
gsw_egr_epoch.sv
gsw_core.sv

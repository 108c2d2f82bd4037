// ============================================================================
// gsw_fv_bind.sv : proof properties bound into the design for simulation
// ============================================================================

bind gsw_fifo gsw_fifo_props #(
  .DEPTH(DEPTH),
  .WIDTH($bits(T))
) u_fifo_props (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .flush_i(flush_i),
  .push_i (push_i),
  .data_i (data_i),
  .full_o (full_o),
  .pop_i  (pop_i),
  .data_o (data_o),
  .empty_o(empty_o),
  .count_o(count_o)
);

bind gsw_rr_arb gsw_rr_arb_props #(
  .N       (N),
  .WEIGHT_W(0)
) u_arb_props (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_i      (req_i),
  .advance_i  (advance_i),
  .gnt_o      (gnt_o),
  .gnt_idx_o  (gnt_idx_o),
  .gnt_valid_o(gnt_valid_o)
);

bind gsw_wrr_arb gsw_rr_arb_props #(
  .N       (N),
  .WEIGHT_W(WEIGHT_W)
) u_arb_props (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_i      (req_i),
  .advance_i  (advance_i),
  .gnt_o      (gnt_o),
  .gnt_idx_o  (gnt_idx_o),
  .gnt_valid_o(gnt_valid_o)
);

bind gsw_fc_gate gsw_fc_gate_props u_gate_props (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .limit_i       (limit_i),
  .check_valid_i (check_valid_i),
  .check_vc_i    (check_vc_i),
  .check_cls_i   (check_cls_i),
  .check_data_i  (check_data_i),
  .check_ok_o    (check_ok_o),
  .advance_i     (advance_i),
  .consume_i     (consume_i),
  .consume_vc_i  (consume_vc_i),
  .consume_cls_i (consume_cls_i),
  .consume_data_i(consume_data_i),
  .epoch_o       (epoch_o),
  .ret_i         (ret_i),
  .hdr_left_i    (hdr_left_q),
  .data_left_i   (data_left_q)
);

bind gsw_buf_free gsw_buf_free_props #(
  .NUM_FREE(NUM_FREE)
) u_free_props (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .take_i        (take_i),
  .free_valid_i  (free_valid_i),
  .free_addr_i   (free_addr_i),
  .row_valid_o   (row_valid_o),
  .next_row_o    (next_row_o),
  .ret_valid_i   (ret_valid_q),
  .ret_addr_i    (ret_addr_q),
  .map_i         (map_q),
  .summary_i     (summary_q),
  .window_i      (window_q),
  .window_any_i  (window_any_q),
  .window_multi_i(window_multi_q),
  .window_group_i(window_group_q),
  .slot_valid_i  (slot_valid_q),
  .slot_row_i    (slot_row_q)
);

bind gsw_qm_order gsw_qm_order_props u_order_props (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .enq_i        (enq_i),
  .enq_barrier_o(enq_barrier_o),
  .posted_ret_i (posted_ret_i),
  .settle_i     (settle_i),
  .enq_cnt_o    (enq_cnt_o),
  .ret_cnt_o    (ret_cnt_o),
  .id_uniform_o (id_uniform_o),
  .id_value_o   (id_value_o)
);

bind gsw_qm gsw_qm_barrier_props u_barrier_props (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .enq_i       (enq_i),
  .posted_ret_i(posted_ret_i),
  .settle_i    (settle_i),
  .cand_o      (cand_o),
  .issue_i     (issue_i),
  .rewind_i    (rewind_i),
  .enq_cnt_o   (enq_cnt_o),
  .ret_cnt_o   (ret_cnt_o)
);

bind gsw_replay gsw_replay_props #(
  .LEN_W(LEN_W),
  .PTR_W(PTR_W)
) u_replay_props (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .flush_i      (flush_i),
  .wr_valid_i   (wr_valid_i),
  .wr_beat_i    (wr_beat_i),
  .wr_len_i     (wr_len_i),
  .wr_seq_i     (wr_seq_i),
  .room_o       (room_o),
  .purge_valid_i(purge_valid_i),
  .purge_seq_i  (purge_seq_i),
  .purge_busy_o (purge_busy_o),
  .replay_go_i  (replay_go_i),
  .replay_busy_o(replay_busy_o),
  .wr_ptr_i     (wr_ptr_q),
  .start_ptr_i  (start_ptr_q),
  .tail_i       (tail_q),
  .head_i       (head_q),
  .purge_read_i (purge_rd_q),
  .index_i      (u_index.g_array.mem_q),
  .index_rdata_i(index_rdata)
);

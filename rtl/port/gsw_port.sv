// ============================================================================
// gsw_port.sv : port slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_port
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  // PHY
  input  phy_beat_t    phy_rx_i,
  input  logic         link_up_i,
  output phy_beat_t    phy_tx_o,
  input  logic         phy_tx_ready_i,
  output logic         retrain_req_o,
  output logic         link_disable_o,

  // Ingress to the core
  output ing_cell_t    ing_cell_o,
  output ing_desc_t    ing_desc_o,
  output ing_end_t     ing_end_o,
  input  fc_release_t  fc_release_i,
  input  logic         egress_empty_i,

  // Egress from the core
  input  egr_xfer_t    egr_xfer_i,
  output logic         egr_ready_o,
  output egr_done_t    egr_done_o,
  output fc_limit_t    fc_limit_o,

  // Control slice
  input  route_table_t route_i,
  input  port_cfg_t    cfg_i,
  output port_status_t status_o,
  output port_err_t    err_o,
  output port_count_t  count_o
);

  // ==========================================================================
  // Nets
  // ==========================================================================
  dl_state_e                             dl_state;
  logic                                  start_ok;
  logic                                  start_waiting;

  tlp_beat_t                             rx_tlp;
  tlp_verdict_t                          rx_verdict;
  gsw_dllp_pkg::dllp_t [DLLP_SLOTS-1:0]  rx_dllp;
  logic                                  tlp_seen;
  logic                                  acknak_valid;
  logic                                  acknak_nak;
  seq_num_t                              acknak_seq;
  logic                                  acknak_taken;
  logic                                  bad_tlp;
  logic                                  bad_dllp;
  logic                                  receiver_error;

  fc_charge_t                            charge;
  logic                                  overflow;
  fc_charge_t                            received;
  fc_release_t                           credit_release;
  fc_limit_t                             fc_limit;
  logic                                  fc_dllp_valid;
  logic                                  fc_dllp_urgent;
  dword_t                                fc_dllp_body;
  logic                                  fc_dllp_taken;
  logic                                  surprise_down;
  logic                                  fc_protocol;

  tlp_beat_t                             tx_tlp;
  logic                                  tx_tlp_ready;
  logic                                  replay_timeout;
  logic                                  replay_rollover;
  logic                                  dl_protocol;
  logic                                  replay;
  logic                                  nak_rx;
  logic                                  nak_tx;
  logic                                  tlp_sent;

  port_err_t                             tl_err;
  logic                                  tlp_rx;
  tlp_bytes_t                            bytes_rx;
  tlp_bytes_t                            sent_bytes;

  assign link_disable_o = cfg_i.link_disable;

  // ==========================================================================
  // Slice edge registers
  // ==========================================================================
  // The route table changes only on configuration writes, so it is taken a
  // cycle late to keep the control slice's timing out of the routing compares.
  // The ingress TC map alone is read ahead of this register, because header
  // decode uses it a cycle before the compares.
  // LinkUp, the containment hold and the empty flag of the buffer slice are
  // registered for the same reason towards the credit counters. The credit
  // releases are registered in the ingress transaction layer, which adds its
  // own returns to them.
  route_table_t route_q;
  logic         link_up_q;
  logic         hold_q;
  logic         egress_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q        <= '0;
      link_up_q      <= 1'b0;
      hold_q         <= 1'b0;
      egress_empty_q <= 1'b0;
    end else begin
      route_q        <= route_i;
      link_up_q      <= link_up_i;
      hold_q         <= cfg_i.contained || cfg_i.link_disable;
      egress_empty_q <= egress_empty_i;
    end
  end

  // ==========================================================================
  // Receive data link layer
  // ==========================================================================
  gsw_dl_rx u_dl_rx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .phy_rx_i        (phy_rx_i),
    .dl_state_i      (dl_state),
    .acknak_limit_i  (cfg_i.acknak_limit),
    .tlp_o           (rx_tlp),
    .verdict_o       (rx_verdict),
    .dllp_o          (rx_dllp),
    .tlp_seen_o      (tlp_seen),
    .acknak_valid_o  (acknak_valid),
    .acknak_nak_o    (acknak_nak),
    .acknak_seq_o    (acknak_seq),
    .acknak_taken_i  (acknak_taken),
    .bad_tlp_o       (bad_tlp),
    .bad_dllp_o      (bad_dllp),
    .receiver_error_o(receiver_error)
  );

  // ==========================================================================
  // Link control and receive credits
  // ==========================================================================
  gsw_link_ctrl u_link_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .link_up_i       (link_up_q),
    .vc1_enable_i    (route_q[PORT_ID].vc1_enable),
    .hold_i          (hold_q),
    .egress_empty_i  (egress_empty_q),
    .dllp_i          (rx_dllp),
    .tlp_seen_i      (tlp_seen),
    .release_i       (credit_release),
    .updatefc_limit_i(cfg_i.updatefc_limit),
    .charge_i        (charge),
    .overflow_o      (overflow),
    .received_i      (received),
    .dl_state_o      (dl_state),
    .start_ok_o      (start_ok),
    .start_waiting_i (start_waiting),
    .fc_limit_o      (fc_limit),
    .fc_dllp_valid_o (fc_dllp_valid),
    .fc_dllp_urgent_o(fc_dllp_urgent),
    .fc_dllp_body_o  (fc_dllp_body),
    .fc_dllp_taken_i (fc_dllp_taken),
    .surprise_down_o (surprise_down),
    .fc_protocol_o   (fc_protocol)
  );

  assign fc_limit_o = fc_limit;

  // ==========================================================================
  // Ingress transaction layer
  // ==========================================================================
  gsw_tl_rx #(
    .PORT_ID(PORT_ID)
  ) u_tl_rx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .route_i     (route_q),
    .next_route_i(route_i[PORT_ID]),
    .tlp_i       (rx_tlp),
    .verdict_i   (rx_verdict),
    .charge_o    (charge),
    .overflow_i  (overflow),
    .received_o  (received),
    .release_i   (fc_release_i),
    .release_o   (credit_release),
    .ing_cell_o  (ing_cell_o),
    .ing_desc_o  (ing_desc_o),
    .ing_end_o   (ing_end_o),
    .err_o       (tl_err),
    .tlp_rx_o    (tlp_rx),
    .bytes_rx_o  (bytes_rx)
  );

  // ==========================================================================
  // Egress formatter
  // ==========================================================================
  gsw_tl_tx u_tl_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dl_state_i  (dl_state),
    .egr_xfer_i  (egr_xfer_i),
    .egr_ready_o (egr_ready_o),
    .egr_done_o  (egr_done_o),
    .tlp_o       (tx_tlp),
    .tlp_ready_i (tx_tlp_ready),
    .sent_bytes_o(sent_bytes)
  );

  // ==========================================================================
  // Transmit data link layer
  // ==========================================================================
  gsw_dl_tx u_dl_tx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .phy_tx_o         (phy_tx_o),
    .phy_tx_ready_i   (phy_tx_ready_i),
    .link_up_i        (link_up_q),
    .dl_state_i       (dl_state),
    .start_ok_i       (start_ok),
    .start_waiting_o  (start_waiting),
    .tlp_i            (tx_tlp),
    .tlp_ready_o      (tx_tlp_ready),
    .acknak_valid_i   (acknak_valid),
    .acknak_nak_i     (acknak_nak),
    .acknak_seq_i     (acknak_seq),
    .acknak_taken_o   (acknak_taken),
    .dllp_i           (rx_dllp),
    .fc_dllp_valid_i  (fc_dllp_valid),
    .fc_dllp_urgent_i (fc_dllp_urgent),
    .fc_dllp_body_i   (fc_dllp_body),
    .fc_dllp_taken_o  (fc_dllp_taken),
    .replay_limit_i   (cfg_i.replay_limit),
    .retrain_req_o    (retrain_req_o),
    .replay_timeout_o (replay_timeout),
    .replay_rollover_o(replay_rollover),
    .dl_protocol_o    (dl_protocol),
    .replay_o         (replay),
    .nak_rx_o         (nak_rx),
    .nak_tx_o         (nak_tx),
    .tlp_sent_o       (tlp_sent)
  );

  // ==========================================================================
  // Status, events and counts
  // ==========================================================================
  port_err_t   err_d;
  port_err_t   err_q;
  port_count_t count_d;
  port_count_t count_q;

  always_comb begin
    status_o          = '0;
    status_o.dl_state = dl_state;
    status_o.link_up  = link_up_q;
    status_o.vc_ready = fc_limit.vc_ready;

    err_d                 = tl_err;
    err_d.bad_tlp         = bad_tlp;
    err_d.bad_dllp        = bad_dllp;
    err_d.replay_timeout  = replay_timeout;
    err_d.replay_rollover = replay_rollover;
    err_d.dl_protocol     = dl_protocol;
    err_d.surprise_down   = surprise_down;
    err_d.receiver_error  = receiver_error;
    err_d.fc_protocol     = fc_protocol;

    count_d          = '0;
    count_d.tlp_rx   = tlp_rx;
    count_d.tlp_tx   = tlp_sent;
    count_d.bytes_rx = bytes_rx;
    count_d.bytes_tx = tlp_sent ? sent_bytes : '0;
    count_d.nak_rx   = nak_rx;
    count_d.nak_tx   = nak_tx;
    count_d.replay   = replay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q   <= '0;
      count_q <= '0;
    end else begin
      err_q   <= err_d;
      count_q <= count_d;
    end
  end

  assign err_o   = err_q;
  assign count_o = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(port_log_with_event, err_o.hdr_log_valid
                                  |-> $onehot({err_o.malformed, err_o.poisoned, err_o.unsupported,
                                               err_o.rx_overflow, err_o.acs_violation,
                                               err_o.unexpected_cpl}))
  `GSW_ASSERT(port_relink_hold_no_tlp,
              dl_state == DL_INACTIVE && link_up_q && !egress_empty_q
              |-> !(phy_tx_o.valid && phy_tx_o.tlp_start))
  `GSW_ASSERT(port_old_link_withdrawn,
              dl_state == DL_INACTIVE && link_up_q && !$past(link_up_q)
              |-> !phy_tx_o.valid)
  `GSW_ASSERT(port_start_only_active,
              phy_tx_o.valid && phy_tx_o.tlp_start && !$past(start_waiting) |-> dl_state == DL_ACTIVE)
  `GSW_ASSERT(port_tlp_tx_with_bytes, tlp_sent |-> sent_bytes != '0)
  `GSW_ASSERT(port_bytes_tx_with_tlp, count_o.bytes_tx != '0 |-> count_o.tlp_tx)
  `GSW_ASSERT_KNOWN(port_tx_valid_known, phy_tx_o.valid)
  `GSW_ASSERT_KNOWN(port_ing_desc_known, ing_desc_o.valid)

endmodule

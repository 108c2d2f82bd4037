// ============================================================================
// gsw_model_bind.sv : attach the link monitor to the switch
// ============================================================================

bind gsw_top gsw_link_monitor u_link_monitor (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .phy_rx_i       (phy_rx_i),
  .link_up_i      (link_up_i),
  .phy_tx_o       (phy_tx_o),
  .phy_tx_ready_i (phy_tx_ready_i),
  .link_disable_o (link_disable_o),
  .s_axi_awvalid_i(s_axi_awvalid_i),
  .s_axi_awready_o(s_axi_awready_o),
  .s_axi_awaddr_i (16'(s_axi_awaddr_i)),
  .s_axi_wvalid_i (s_axi_wvalid_i),
  .s_axi_wready_o (s_axi_wready_o),
  .s_axi_wdata_i  (s_axi_wdata_i),
  .s_axi_wstrb_i  (s_axi_wstrb_i),
  .s_axi_bvalid_o (s_axi_bvalid_o),
  .s_axi_bready_i (s_axi_bready_i),
  .s_axi_arvalid_i(s_axi_arvalid_i),
  .s_axi_arready_o(s_axi_arready_o),
`ifndef GSW_GATE_NETLIST
  .dl_state_i     ({g_port[7].u_port.dl_state,
                    g_port[6].u_port.dl_state,
                    g_port[5].u_port.dl_state,
                    g_port[4].u_port.dl_state,
                    g_port[3].u_port.dl_state,
                    g_port[2].u_port.dl_state,
                    g_port[1].u_port.dl_state,
                    g_port[0].u_port.dl_state})
`else
  // A port netlist keeps no internal names, so its status output is read
  .dl_state_i     ({port_status[7].dl_state,
                    port_status[6].dl_state,
                    port_status[5].dl_state,
                    port_status[4].dl_state,
                    port_status[3].dl_state,
                    port_status[2].dl_state,
                    port_status[1].dl_state,
                    port_status[0].dl_state})
`endif
);

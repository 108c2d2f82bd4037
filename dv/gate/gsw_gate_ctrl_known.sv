// ============================================================================
// gsw_gate_ctrl_known.sv : control slice outputs known after reset
// ============================================================================

module gsw_gate_ctrl_known
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  s_axi_awready_i,
  input logic                                  s_axi_wready_i,
  input logic                                  s_axi_bvalid_i,
  input logic                                  s_axi_arready_i,
  input logic                                  s_axi_rvalid_i,
  input logic         [NUM_DS_PORTS-1:0]       slot_power_en_i,
  input logic         [NUM_DS_PORTS-1:0][1:0]  slot_attn_ind_i,
  input logic         [NUM_DS_PORTS-1:0][1:0]  slot_power_ind_i,
  input route_table_t                          route_i,
  input port_cfg_t    [NUM_PORTS-1:0]          port_cfg_i,
  input logic                                  int_rx_ready_i,
  input int_tx_t      [NUM_PORTS-1:0]          int_tx_i,
  input arb_cfg_t     [NUM_PORTS-1:0]          arb_cfg_i,
  input logic         [NUM_PORTS-1:0]          port_contained_i
);

  logic [NUM_PORTS-1:0] int_tx_valid;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      int_tx_valid[port] = int_tx_i[port].valid;
    end
  end

  control_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({s_axi_awready_i, s_axi_wready_i, s_axi_bvalid_i, s_axi_arready_i,
                 s_axi_rvalid_i, slot_power_en_i, slot_attn_ind_i, slot_power_ind_i, route_i,
                 port_cfg_i, int_rx_ready_i, int_tx_valid, arb_cfg_i, port_contained_i}))
  else $error("%m: a control output of the control slice is unknown after reset");

endmodule

bind gsw_top gsw_gate_ctrl_known u_gate_ctrl_known (
  .clk_i           (clk_i),
  .rst_ni          (rst_sync_n),
  .s_axi_awready_i (s_axi_awready_o),
  .s_axi_wready_i  (s_axi_wready_o),
  .s_axi_bvalid_i  (s_axi_bvalid_o),
  .s_axi_arready_i (s_axi_arready_o),
  .s_axi_rvalid_i  (s_axi_rvalid_o),
  .slot_power_en_i (slot_power_en_o),
  .slot_attn_ind_i (slot_attn_ind_o),
  .slot_power_ind_i(slot_power_ind_o),
  .route_i         (route),
  .port_cfg_i      (port_cfg),
  .int_rx_ready_i  (int_rx_ready),
  .int_tx_i        (int_tx),
  .arb_cfg_i       (arb_cfg),
  .port_contained_i(port_contained)
);

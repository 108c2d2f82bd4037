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

endmodule

// ============================================================================
// gsw_core.sv : buffer and queue slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_core
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // Ingress from the ports
  input  ing_cell_t    [NUM_PORTS-1:0] ing_cell_i,
  input  ing_desc_t    [NUM_PORTS-1:0] ing_desc_i,
  input  ing_end_t     [NUM_PORTS-1:0] ing_end_i,
  output fc_release_t  [NUM_PORTS-1:0] fc_release_o,

  // Egress to the ports
  output egr_xfer_t    [NUM_PORTS-1:0] egr_xfer_o,
  input  logic         [NUM_PORTS-1:0] egr_ready_i,
  input  egr_done_t    [NUM_PORTS-1:0] egr_done_i,
  input  fc_limit_t    [NUM_PORTS-1:0] fc_limit_i,
  input  port_status_t [NUM_PORTS-1:0] port_status_i,
  input  logic         [NUM_PORTS-1:0] port_contained_i,

  // Internal function
  output int_rx_t                      int_rx_o,
  input  logic                         int_rx_ready_i,
  input  int_tx_t      [NUM_PORTS-1:0] int_tx_i,
  output logic         [NUM_PORTS-1:0] int_tx_pop_o,

  // Management
  input  arb_cfg_t     [NUM_PORTS-1:0] arb_cfg_i,
  output core_count_t  [NUM_PORTS-1:0] count_o
);

endmodule

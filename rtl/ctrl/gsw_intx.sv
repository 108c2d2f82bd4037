// ============================================================================
// gsw_intx.sv : aggregation of INTx virtual wires
// ============================================================================

`include "gsw_assert.svh"

module gsw_intx
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Assert_INTx and Deassert_INTx received on the ports
  input  intx_msg_t            msg_i,

  // Each bridge's own wire, and the ports whose wires are cleared
  input  logic [NUM_PORTS-1:0] bridge_intx_i,
  input  logic [NUM_PORTS-1:0] clear_i,

  input  logic [15:0]          requester_id_i,
  input  logic                 upstream_active_i,

  // To the internal TLP source
  output msg_req_t             req_o,
  input  logic                 ready_i
);

  assign req_o = '0;

endmodule

// ============================================================================
// gsw_err_msg.sv : error messages sent and forwarded upstream
// ============================================================================

`include "gsw_assert.svh"

module gsw_err_msg
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Requests of the bridges by severity
  input  logic        [NUM_PORTS-1:0][2:0] report_i,
  input  bridge_ctl_t [NUM_PORTS-1:0]   ctl_i,

  // Messages received from the ports
  input  err_msg_t                      rx_msg_i,

  // To the internal TLP source
  output msg_req_t                      req_o,
  input  logic                          ready_i,

  // A received message dropped for a clear SERR# Enable
  output logic                          fwd_drop_o
);

  assign req_o      = '0;
  assign fwd_drop_o = 1'b0;

endmodule

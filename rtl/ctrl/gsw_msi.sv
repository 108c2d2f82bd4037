// ============================================================================
// gsw_msi.sv : message signalled interrupts of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_msi
  import gsw_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       hot_reset_i,

  // Configuration access
  input  cfg_wr_t                    cfg_wr_i,
  input  cfg_wr_t                    mgmt_wr_i,
  input  cfg_addr_t                  cfg_rd_addr_i,
  input  cfg_addr_t                  mgmt_rd_addr_i,
  output cap_rd_t                    rd_o,

  input  bridge_ctl_t                ctl_i,
  input  logic [NUM_IRQ_SOURCES-1:0] irq_i,

  // Memory write to the internal TLP source
  output msg_req_t                   req_o,
  input  logic                       ready_i,

  // The bridge's own INTx wire while MSI is disabled
  output logic                       intx_o
);

  assign rd_o   = '0;
  assign req_o  = '0;
  assign intx_o = 1'b0;

endmodule

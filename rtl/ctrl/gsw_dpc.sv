// ============================================================================
// gsw_dpc.sv : downstream port containment of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_dpc
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE = 1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         hot_reset_i,

  // Configuration access
  input  cfg_wr_t      cfg_wr_i,
  input  cfg_wr_t      mgmt_wr_i,
  input  cfg_addr_t    cfg_rd_addr_i,
  input  cfg_addr_t    mgmt_rd_addr_i,
  output cap_rd_t      rd_o,

  // Triggers
  input  logic         uncor_fatal_i,
  input  logic         uncor_nonfatal_i,
  input  err_msg_t     rx_msg_i,
  input  port_status_t port_status_i,
  input  logic         surprise_down_i,

  // Queues of the port in the buffer slice are empty
  input  logic         port_empty_i,

  output logic         contained_o,
  output logic         cpl_abort_o,
  output logic         irq_o,
  output logic         err_cor_o
);

  assign rd_o        = '0;
  assign contained_o = 1'b0;
  assign cpl_abort_o = 1'b0;
  assign irq_o       = 1'b0;
  assign err_cor_o   = 1'b0;

endmodule

// ============================================================================
// gsw_aer.sv : advanced error reporting of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_aer
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        hot_reset_i,

  // Configuration access
  input  cfg_wr_t     cfg_wr_i,
  input  cfg_wr_t     mgmt_wr_i,
  input  cfg_addr_t   cfg_rd_addr_i,
  input  cfg_addr_t   mgmt_rd_addr_i,
  output cap_rd_t     rd_o,

  // Events
  input  port_err_t   port_err_i,
  input  logic        dpc_cor_i,
  input  bridge_ctl_t ctl_i,

  // Message requests by severity, and unmasked uncorrectable errors
  output logic [2:0]  report_o,
  output logic        uncor_fatal_o,
  output logic        uncor_nonfatal_o
);

  assign rd_o             = '0;
  assign report_o         = '0;
  assign uncor_fatal_o    = 1'b0;
  assign uncor_nonfatal_o = 1'b0;

endmodule

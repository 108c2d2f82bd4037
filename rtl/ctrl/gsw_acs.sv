// ============================================================================
// gsw_acs.sv : access control services of one downstream bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_acs
  import gsw_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      hot_reset_i,

  // Configuration access
  input  cfg_wr_t   cfg_wr_i,
  input  cfg_wr_t   mgmt_wr_i,
  input  cfg_addr_t cfg_rd_addr_i,
  input  cfg_addr_t mgmt_rd_addr_i,
  output cap_rd_t   rd_o,

  output acs_ctl_t  acs_o
);

  assign rd_o  = '0;
  assign acs_o = '0;

endmodule

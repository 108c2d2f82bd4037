// ============================================================================
// gsw_hotplug.sv : hot-plug slot of one downstream bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_hotplug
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

  // Slot, inputs synchronized
  input  logic         presence_i,
  input  logic         attn_button_i,
  input  logic         power_fault_i,
  input  logic         power_good_i,
  output logic         power_en_o,
  output logic [1:0]   attn_ind_o,
  output logic [1:0]   power_ind_o,

  input  port_status_t port_status_i,

  // Link held down while the slot has no power
  output logic         link_hold_o,
  output logic         irq_o
);

  assign rd_o        = '0;
  assign power_en_o  = 1'b0;
  assign attn_ind_o  = 2'b11;
  assign power_ind_o = 2'b11;
  assign link_hold_o = 1'b0;
  assign irq_o       = 1'b0;

endmodule

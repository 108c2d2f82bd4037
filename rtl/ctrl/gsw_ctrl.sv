// ============================================================================
// gsw_ctrl.sv : control slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_ctrl
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
#(
  parameter int unsigned AXI_ADDR_W = 16
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // AXI4-Lite management slave
  input  logic                                 s_axi_awvalid_i,
  output logic                                 s_axi_awready_o,
  input  logic [AXI_ADDR_W-1:0]                s_axi_awaddr_i,
  input  logic [2:0]                           s_axi_awprot_i,
  input  logic                                 s_axi_wvalid_i,
  output logic                                 s_axi_wready_o,
  input  logic [31:0]                          s_axi_wdata_i,
  input  logic [3:0]                           s_axi_wstrb_i,
  output logic                                 s_axi_bvalid_o,
  input  logic                                 s_axi_bready_i,
  output logic [1:0]                           s_axi_bresp_o,
  input  logic                                 s_axi_arvalid_i,
  output logic                                 s_axi_arready_o,
  input  logic [AXI_ADDR_W-1:0]                s_axi_araddr_i,
  input  logic [2:0]                           s_axi_arprot_i,
  output logic                                 s_axi_rvalid_o,
  input  logic                                 s_axi_rready_i,
  output logic [31:0]                          s_axi_rdata_o,
  output logic [1:0]                           s_axi_rresp_o,

  // Slot signals of the downstream ports, entry 0 is port 1
  input  logic [NUM_DS_PORTS-1:0]              slot_presence_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_attn_button_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_power_fault_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_power_good_i,
  output logic [NUM_DS_PORTS-1:0]              slot_power_en_o,
  output logic [NUM_DS_PORTS-1:0][1:0]         slot_attn_ind_o,
  output logic [NUM_DS_PORTS-1:0][1:0]         slot_power_ind_o,

  // Port slices
  output route_table_t                         route_o,
  output port_cfg_t    [NUM_PORTS-1:0]         port_cfg_o,
  input  port_status_t [NUM_PORTS-1:0]         port_status_i,
  input  port_err_t    [NUM_PORTS-1:0]         port_err_i,
  input  port_count_t  [NUM_PORTS-1:0]         port_count_i,

  // Buffer and queue slice
  input  int_rx_t                              int_rx_i,
  output logic                                 int_rx_ready_o,
  output int_tx_t      [NUM_PORTS-1:0]         int_tx_o,
  input  logic         [NUM_PORTS-1:0]         int_tx_pop_i,
  output arb_cfg_t     [NUM_PORTS-1:0]         arb_cfg_o,
  output logic         [NUM_PORTS-1:0]         port_contained_o,
  input  core_count_t  [NUM_PORTS-1:0]         core_count_i
);

endmodule

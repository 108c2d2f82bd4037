// ============================================================================
// gsw_top.sv : eight-port switch top level
// ============================================================================

`include "gsw_assert.svh"

module gsw_top
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
#(
  parameter int unsigned AXI_ADDR_W = 16
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // PHY interface, one entry per port
  input  phy_beat_t [NUM_PORTS-1:0]            phy_rx_i,
  input  logic      [NUM_PORTS-1:0]            link_up_i,
  output phy_beat_t [NUM_PORTS-1:0]            phy_tx_o,
  input  logic      [NUM_PORTS-1:0]            phy_tx_ready_i,
  output logic      [NUM_PORTS-1:0]            retrain_req_o,
  output logic      [NUM_PORTS-1:0]            link_disable_o,

  // Slot signals of the downstream ports, entry 0 is port 1
  input  logic [NUM_DS_PORTS-1:0]              slot_presence_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_attn_button_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_power_fault_i,
  input  logic [NUM_DS_PORTS-1:0]              slot_power_good_i,
  output logic [NUM_DS_PORTS-1:0]              slot_power_en_o,
  output logic [NUM_DS_PORTS-1:0][1:0]         slot_attn_ind_o,
  output logic [NUM_DS_PORTS-1:0][1:0]         slot_power_ind_o,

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
  output logic [1:0]                           s_axi_rresp_o
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_sync_n;

  gsw_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Slice nets
  // --------------------------------------------------------------------------
  ing_cell_t    [NUM_PORTS-1:0] ing_cell;
  ing_desc_t    [NUM_PORTS-1:0] ing_desc;
  ing_end_t     [NUM_PORTS-1:0] ing_end;
  fc_release_t  [NUM_PORTS-1:0] fc_release;
  egr_xfer_t    [NUM_PORTS-1:0] egr_xfer;
  logic         [NUM_PORTS-1:0] egr_ready;
  egr_done_t    [NUM_PORTS-1:0] egr_done;
  fc_limit_t    [NUM_PORTS-1:0] fc_limit;
  route_table_t                 route;
  port_cfg_t    [NUM_PORTS-1:0] port_cfg;
  port_status_t [NUM_PORTS-1:0] port_status;
  port_err_t    [NUM_PORTS-1:0] port_err;
  port_count_t  [NUM_PORTS-1:0] port_count;
  int_rx_t                      int_rx;
  logic                         int_rx_ready;
  int_tx_t      [NUM_PORTS-1:0] int_tx;
  logic         [NUM_PORTS-1:0] int_tx_pop;
  arb_cfg_t     [NUM_PORTS-1:0] arb_cfg;
  logic         [NUM_PORTS-1:0] port_contained;
  logic         [NUM_PORTS-1:0] port_release;
  logic         [NUM_PORTS-1:0] port_empty;
  core_count_t  [NUM_PORTS-1:0] core_count;
  phy_beat_t    [NUM_PORTS-1:0] port_tx;

  // --------------------------------------------------------------------------
  // Port slices
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    gsw_port #(
      .PORT_ID(port)
    ) u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .phy_rx_i      (phy_rx_i[port]),
      .link_up_i     (link_up_i[port]),
      .phy_tx_o      (port_tx[port]),
      .phy_tx_ready_i(phy_tx_ready_i[port]),
      .retrain_req_o (retrain_req_o[port]),
      .link_disable_o(link_disable_o[port]),
      .ing_cell_o    (ing_cell[port]),
      .ing_desc_o    (ing_desc[port]),
      .ing_end_o     (ing_end[port]),
      .fc_release_i  (fc_release[port]),
      .egress_empty_i(port_empty[port]),
      .egr_xfer_i    (egr_xfer[port]),
      .egr_ready_o   (egr_ready[port]),
      .egr_done_o    (egr_done[port]),
      .fc_limit_o    (fc_limit[port]),
      .route_i       (route),
      .cfg_i         (port_cfg[port]),
      .status_o      (port_status[port]),
      .err_o         (port_err[port]),
      .count_o       (port_count[port])
    );

    // The transmit registers clear only once the reset has passed the
    // synchronizer, so the valid is also gated with the reset pin itself.
    always_comb begin
      phy_tx_o[port]       = port_tx[port];
      phy_tx_o[port].valid = port_tx[port].valid && rst_ni;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer and queue slice
  // --------------------------------------------------------------------------
  gsw_core u_core (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .ing_cell_i      (ing_cell),
    .ing_desc_i      (ing_desc),
    .ing_end_i       (ing_end),
    .fc_release_o    (fc_release),
    .egr_xfer_o      (egr_xfer),
    .egr_ready_i     (egr_ready),
    .egr_done_i      (egr_done),
    .fc_limit_i      (fc_limit),
    .port_status_i   (port_status),
    .port_contained_i(port_contained),
    .port_release_i  (port_release),
    .port_empty_o    (port_empty),
    .int_rx_o        (int_rx),
    .int_rx_ready_i  (int_rx_ready),
    .int_tx_i        (int_tx),
    .int_tx_pop_o    (int_tx_pop),
    .arb_cfg_i       (arb_cfg),
    .count_o         (core_count)
  );

  // --------------------------------------------------------------------------
  // Control slice
  // --------------------------------------------------------------------------
  gsw_ctrl #(
    .AXI_ADDR_W(AXI_ADDR_W)
  ) u_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .s_axi_awvalid_i   (s_axi_awvalid_i),
    .s_axi_awready_o   (s_axi_awready_o),
    .s_axi_awaddr_i    (s_axi_awaddr_i),
    .s_axi_awprot_i    (s_axi_awprot_i),
    .s_axi_wvalid_i    (s_axi_wvalid_i),
    .s_axi_wready_o    (s_axi_wready_o),
    .s_axi_wdata_i     (s_axi_wdata_i),
    .s_axi_wstrb_i     (s_axi_wstrb_i),
    .s_axi_bvalid_o    (s_axi_bvalid_o),
    .s_axi_bready_i    (s_axi_bready_i),
    .s_axi_bresp_o     (s_axi_bresp_o),
    .s_axi_arvalid_i   (s_axi_arvalid_i),
    .s_axi_arready_o   (s_axi_arready_o),
    .s_axi_araddr_i    (s_axi_araddr_i),
    .s_axi_arprot_i    (s_axi_arprot_i),
    .s_axi_rvalid_o    (s_axi_rvalid_o),
    .s_axi_rready_i    (s_axi_rready_i),
    .s_axi_rdata_o     (s_axi_rdata_o),
    .s_axi_rresp_o     (s_axi_rresp_o),
    .slot_presence_i   (slot_presence_i),
    .slot_attn_button_i(slot_attn_button_i),
    .slot_power_fault_i(slot_power_fault_i),
    .slot_power_good_i (slot_power_good_i),
    .slot_power_en_o   (slot_power_en_o),
    .slot_attn_ind_o   (slot_attn_ind_o),
    .slot_power_ind_o  (slot_power_ind_o),
    .route_o           (route),
    .port_cfg_o        (port_cfg),
    .port_status_i     (port_status),
    .port_err_i        (port_err),
    .port_count_i      (port_count),
    .int_rx_i          (int_rx),
    .int_rx_ready_o    (int_rx_ready),
    .int_tx_o          (int_tx),
    .int_tx_pop_i      (int_tx_pop),
    .arb_cfg_o         (arb_cfg),
    .port_contained_o  (port_contained),
    .port_release_o    (port_release),
    .port_empty_i      (port_empty),
    .core_count_i      (core_count)
  );

endmodule

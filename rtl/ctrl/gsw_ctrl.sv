// ============================================================================
// gsw_ctrl.sv : control slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_ctrl
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned AXI_ADDR_W = 16
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // AXI4-Lite management slave
  input  logic                                 s_axi_awvalid_i,
  output logic                                 s_axi_awready_o,
  input  logic [AXI_ADDR_W-1:0]                s_axi_awaddr_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Every access is treated alike whatever its protection type.
  input  logic [2:0]                           s_axi_awprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  // Reads ignore their protection type as well.
  input  logic [2:0]                           s_axi_arprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  // Error reports are taken by AER logging, which is not in this slice yet.
  input  port_err_t    [NUM_PORTS-1:0]         port_err_i,
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned DROP_W      = $clog2(NUM_PORTS * (QUEUE_DEPTH + 1) + 1);

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  cfg_wr_t   [NUM_PORTS-1:0]       engine_wr;
  cfg_wr_t   [NUM_PORTS-1:0]       mgmt_wr;
  cfg_addr_t                       engine_rd_addr;
  cfg_addr_t                       mgmt_rd_addr;
  logic      [NUM_PORTS-1:0][31:0] engine_rd_data;
  logic      [NUM_PORTS-1:0][31:0] mgmt_rd_data;
  logic      [NUM_PORTS-1:0]       sec_bus_reset;
  /* verilator lint_off UNUSEDSIGNAL */
  // The upstream bridge has no Link Disable bit.
  logic      [NUM_PORTS-1:0]       link_disable_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_PORTS-1:0]       hot_reset;
  logic      [NUM_PORTS-1:0]       link_disable;
  logic      [NUM_PORTS-1:0]       link_disable_q;
  logic      [NUM_PORTS-1:0]       contained;
  logic                            upstream_active;

  logic                            cpl_push;
  port_id_t                        cpl_port;
  tlp_desc_t                       cpl_desc;
  logic      [NUM_PORTS-1:0]       cpl_full;
  logic      [DROP_W-1:0]          int_drop;
  int_event_t                      int_event;

  logic      [NUM_DS_PORTS-1:0]    presence;
  logic      [NUM_DS_PORTS-1:0]    attn_button;
  logic      [NUM_DS_PORTS-1:0]    power_fault;
  logic      [NUM_DS_PORTS-1:0]    power_good;

  logic      [15:0]                acknak_limit;
  logic      [15:0]                replay_limit;
  logic      [15:0]                updatefc_limit;

  // --------------------------------------------------------------------------
  // Slot inputs
  // --------------------------------------------------------------------------
  // Slot signals come from the board without a clock relation to the core.
  gsw_sync #(
    .WIDTH(4 * NUM_DS_PORTS)
  ) u_slot_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i({slot_presence_i, slot_attn_button_i, slot_power_fault_i, slot_power_good_i}),
    .data_o({presence, attn_button, power_fault, power_good})
  );

  // --------------------------------------------------------------------------
  // Resets and link control
  // --------------------------------------------------------------------------
  assign upstream_active = port_status_i[UPSTREAM_PORT].dl_state == DL_ACTIVE;

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_link
    if (b == UPSTREAM_PORT) begin : g_upstream
      assign hot_reset[b]    = !upstream_active;
      assign link_disable[b] = 1'b0;
    end else begin : g_downstream
      assign hot_reset[b]    = !upstream_active || sec_bus_reset[UPSTREAM_PORT];
      assign link_disable[b] = hot_reset[b] || sec_bus_reset[b] || link_disable_bit[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_disable_q <= '0;
    end else begin
      link_disable_q <= link_disable;
    end
  end

  // Containment is not implemented yet.
  assign contained        = '0;
  assign port_contained_o = contained;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg_o[p].acknak_limit   = acknak_limit;
      port_cfg_o[p].replay_limit   = replay_limit;
      port_cfg_o[p].updatefc_limit = updatefc_limit;
      port_cfg_o[p].link_disable   = link_disable_q[p];
      port_cfg_o[p].contained      = contained[p];
    end
  end

  // --------------------------------------------------------------------------
  // Configuration space
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bridge
    logic       slot_presence;
    logic       slot_button;
    logic       slot_fault;
    /* verilator lint_off UNUSEDSIGNAL */
    // The upstream bridge has no slot, so these stay open there.
    logic       power_en;
    logic [1:0] attn_ind;
    logic [1:0] power_ind;
    /* verilator lint_on UNUSEDSIGNAL */

    if (b == UPSTREAM_PORT) begin : g_no_slot
      assign slot_presence = 1'b0;
      assign slot_button   = 1'b0;
      assign slot_fault    = 1'b0;
    end else begin : g_slot
      assign slot_presence          = presence[b-1];
      assign slot_button            = attn_button[b-1];
      assign slot_fault             = power_fault[b-1];
      assign slot_power_en_o[b-1]   = power_en;
      assign slot_attn_ind_o[b-1]   = attn_ind;
      assign slot_power_ind_o[b-1]  = power_ind;
    end

    gsw_cfg_space #(
      .BRIDGE(b)
    ) u_cfg_space (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hot_reset_i       (hot_reset[b]),
      .cfg_wr_i          (engine_wr[b]),
      .mgmt_wr_i         (mgmt_wr[b]),
      .cfg_rd_addr_i     (engine_rd_addr),
      .cfg_rd_data_o     (engine_rd_data[b]),
      .mgmt_rd_addr_i    (mgmt_rd_addr),
      .mgmt_rd_data_o    (mgmt_rd_data[b]),
      .port_status_i     (port_status_i[b]),
      .slot_presence_i   (slot_presence),
      .slot_attn_button_i(slot_button),
      .slot_power_fault_i(slot_fault),
      .slot_power_en_o   (power_en),
      .slot_attn_ind_o   (attn_ind),
      .slot_power_ind_o  (power_ind),
      .route_o           (route_o[b]),
      .sec_bus_reset_o   (sec_bus_reset[b]),
      .link_disable_o    (link_disable_bit[b])
    );
  end

  // --------------------------------------------------------------------------
  // Internal completer and TLP source
  // --------------------------------------------------------------------------
  gsw_cfg_engine u_cfg_engine (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .int_rx_i      (int_rx_i),
    .int_rx_ready_o(int_rx_ready_o),
    .route_i       (route_o),
    .cfg_rd_addr_o (engine_rd_addr),
    .cfg_rd_data_i (engine_rd_data),
    .cfg_wr_o      (engine_wr),
    .cpl_push_o    (cpl_push),
    .cpl_port_o    (cpl_port),
    .cpl_desc_o    (cpl_desc),
    .cpl_full_i    (cpl_full),
    .event_o       (int_event)
  );

  gsw_tlp_gen #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_tlp_gen (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (cpl_push),
    .push_port_i  (cpl_port),
    .push_desc_i  (cpl_desc),
    .full_o       (cpl_full),
    .port_status_i(port_status_i),
    .int_tx_o     (int_tx_o),
    .int_tx_pop_i (int_tx_pop_i),
    .drop_count_o (int_drop)
  );

  // --------------------------------------------------------------------------
  // Management
  // --------------------------------------------------------------------------
  gsw_mgmt_axi #(
    .AXI_ADDR_W(AXI_ADDR_W),
    .DROP_W    (DROP_W)
  ) u_mgmt_axi (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .s_axi_awvalid_i   (s_axi_awvalid_i),
    .s_axi_awready_o   (s_axi_awready_o),
    .s_axi_awaddr_i    (s_axi_awaddr_i),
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
    .s_axi_rvalid_o    (s_axi_rvalid_o),
    .s_axi_rready_i    (s_axi_rready_i),
    .s_axi_rdata_o     (s_axi_rdata_o),
    .s_axi_rresp_o     (s_axi_rresp_o),
    .cfg_wr_o          (mgmt_wr),
    .cfg_rd_addr_o     (mgmt_rd_addr),
    .cfg_rd_data_i     (mgmt_rd_data),
    .port_status_i     (port_status_i),
    .link_disable_i    (link_disable_q),
    .contained_i       (contained),
    .slot_presence_i   (presence),
    .slot_power_good_i (power_good),
    .slot_power_fault_i(power_fault),
    .port_count_i      (port_count_i),
    .core_count_i      (core_count_i),
    .int_event_i       (int_event),
    .int_drop_i        (int_drop),
    .acknak_limit_o    (acknak_limit),
    .replay_limit_o    (replay_limit),
    .updatefc_limit_o  (updatefc_limit),
    .arb_cfg_o         (arb_cfg_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(port_cfg_known, port_cfg_o)
  `GSW_ASSERT_KNOWN(int_tx_valid_known, {int_tx_o[7].valid, int_tx_o[6].valid, int_tx_o[5].valid,
                                         int_tx_o[4].valid, int_tx_o[3].valid, int_tx_o[2].valid,
                                         int_tx_o[1].valid, int_tx_o[0].valid})
  `GSW_ASSERT(upstream_never_disabled, !port_cfg_o[UPSTREAM_PORT].link_disable)

endmodule

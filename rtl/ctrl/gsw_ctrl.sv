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
  input  port_err_t    [NUM_PORTS-1:0]         port_err_i,
  input  port_count_t  [NUM_PORTS-1:0]         port_count_i,

  // Buffer and queue slice
  input  int_rx_t                              int_rx_i,
  output logic                                 int_rx_ready_o,
  output int_tx_t      [NUM_PORTS-1:0]         int_tx_o,
  input  logic         [NUM_PORTS-1:0]         int_tx_pop_i,
  output arb_cfg_t     [NUM_PORTS-1:0]         arb_cfg_o,
  output logic         [NUM_PORTS-1:0]         port_contained_o,
  output logic         [NUM_PORTS-1:0]         port_release_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only downstream ports are contained, so entry 0 is never read.
  input  logic         [NUM_PORTS-1:0]         port_empty_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  core_count_t  [NUM_PORTS-1:0]         core_count_i
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned DROP_W      = $clog2(NUM_PORTS * (QUEUE_DEPTH + 1) + 1);

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  cfg_wr_t     [NUM_PORTS-1:0]       engine_wr;
  cfg_wr_t     [NUM_PORTS-1:0]       mgmt_wr;
  cfg_addr_t                         engine_rd_addr;
  cfg_addr_t                         mgmt_rd_addr;
  logic        [NUM_PORTS-1:0][31:0] engine_rd_data;
  logic        [NUM_PORTS-1:0][31:0] mgmt_rd_data;
  cap_rd_t     [NUM_PORTS-1:0]       cap_rd;
  bridge_route_t [NUM_PORTS-1:0]     base_route;
  bridge_ctl_t [NUM_PORTS-1:0]       bridge_ctl;
  acs_ctl_t    [NUM_PORTS-1:0]       acs;
  logic        [NUM_PORTS-1:0]       sec_bus_reset;
  /* verilator lint_off UNUSEDSIGNAL */
  // The upstream bridge has no Link Disable bit.
  logic        [NUM_PORTS-1:0]       link_disable_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_PORTS-1:0]       hot_reset;
  logic        [NUM_PORTS-1:0]       link_disable;
  logic        [NUM_PORTS-1:0]       link_disable_q;
  logic        [NUM_PORTS-1:0]       contained;
  logic        [NUM_PORTS-1:0]       release_req;
  logic        [NUM_PORTS-1:0]       cpl_abort;
  /* verilator lint_off UNUSEDSIGNAL */
  // The upstream bridge has no slot and is never contained, so entry 0 of
  // these is tied off or unread.
  logic        [NUM_PORTS-1:0]       slot_hold;
  logic        [NUM_PORTS-1:0]       uncor_fatal;
  logic        [NUM_PORTS-1:0]       uncor_nonfatal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              upstream_active;
  logic        [7:0]                 internal_bus;

  logic        [NUM_PORTS-1:0]       int_push;
  tlp_desc_t                         int_push_desc;
  logic                              int_push_barrier_valid;
  order_cnt_t  [NUM_PORTS-1:0]       int_push_barrier;
  logic        [NUM_PORTS-1:0]       int_push_full;
  logic        [NUM_PORTS-1:0]       int_push_active;
  logic        [DROP_W-1:0]          int_drop;
  logic        [DROP_W-1:0]          int_copy_drop;
  logic        [DROP_W-1:0]          int_up_drop;
  int_event_t                        engine_event;
  int_tx_t     [NUM_PORTS-1:0]       int_tx_gen;
  logic                              copy_settle;
  int_event_t                        int_event;

  err_msg_t                          err_msg;
  intx_msg_t                         intx_msg;
  msg_ur_t                           msg_ur;
  msg_req_t    [NUM_UP_SOURCES-1:0]  up_req;
  logic        [NUM_UP_SOURCES-1:0]  up_ready;
  logic        [NUM_PORTS-1:0][2:0]  err_report;
  logic        [NUM_PORTS-1:0]       dpc_err_cor;
  logic        [NUM_PORTS-1:0]       dpc_msg_trigger;
  logic        [NUM_PORTS-1:0][2:0]  dpc_own_trigger;
  logic        [NUM_PORTS-1:0]       dpc_surprise_trigger;
  logic        [NUM_PORTS-1:0][NUM_IRQ_SOURCES-1:0] irq;
  logic        [NUM_PORTS-1:0]       bridge_intx;
  logic        [NUM_PORTS-1:0]       intx_clear;
  logic                              err_fwd_drop;

  logic        [NUM_DS_PORTS-1:0]    presence;
  logic        [NUM_DS_PORTS-1:0]    attn_button;
  logic        [NUM_DS_PORTS-1:0]    power_fault;
  logic        [NUM_DS_PORTS-1:0]    power_good;

  logic        [15:0]                acknak_limit;
  logic        [15:0]                replay_limit;
  logic        [15:0]                updatefc_limit;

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
  assign internal_bus    = base_route[UPSTREAM_PORT].sec_bus;

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_link
    if (b == UPSTREAM_PORT) begin : g_upstream
      assign hot_reset[b]    = !upstream_active;
      assign link_disable[b] = 1'b0;
    end else begin : g_downstream
      assign hot_reset[b]    = !upstream_active || sec_bus_reset[UPSTREAM_PORT];
      assign link_disable[b] = hot_reset[b] || sec_bus_reset[b] || link_disable_bit[b]
                               || contained[b] || slot_hold[b];
    end

    // A port's virtual wires drop with its link, containment or reset
    assign intx_clear[b] = port_status_i[b].dl_state != DL_ACTIVE || contained[b]
                           || hot_reset[b] || sec_bus_reset[b];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_disable_q <= '0;
    end else begin
      link_disable_q <= link_disable;
    end
  end

  assign port_contained_o = contained;
  assign port_release_o   = release_req;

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
  // Bridges
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bridge
    cfg_access_t access;
    cap_rd_t     aer_rd;
    cap_rd_t     msi_rd;
    cap_rd_t     ds_rd;

    assign access.cfg_wr       = engine_wr[b];
    assign access.mgmt_wr      = mgmt_wr[b];
    assign access.cfg_rd_addr  = engine_rd_addr;
    assign access.mgmt_rd_addr = mgmt_rd_addr;

    gsw_cfg_space #(
      .BRIDGE(b)
    ) u_cfg_space (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hot_reset_i    (hot_reset[b]),
      .access_i       (access),
      .cfg_rd_data_o  (engine_rd_data[b]),
      .mgmt_rd_data_o (mgmt_rd_data[b]),
      .cap_rd_i       (cap_rd[b]),
      .port_status_i  (port_status_i[b]),
      .internal_bus_i (internal_bus),
      .route_o        (base_route[b]),
      .ctl_o          (bridge_ctl[b]),
      .sec_bus_reset_o(sec_bus_reset[b]),
      .link_disable_o (link_disable_bit[b])
    );

    gsw_aer #(
      .BRIDGE(b)
    ) u_aer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hot_reset_i     (hot_reset[b]),
      .access_i        (access),
      .rd_o            (aer_rd),
      .port_err_i      (port_err_i[b]),
      .msg_ur_i        (msg_ur),
      .dpc_cor_i       (dpc_err_cor[b]),
      .dpc_trigger_i   (dpc_own_trigger[b]),
      .dpc_surprise_i  (dpc_surprise_trigger[b]),
      .ctl_i           (bridge_ctl[b]),
      .report_o        (err_report[b]),
      .uncor_fatal_o   (uncor_fatal[b]),
      .uncor_nonfatal_o(uncor_nonfatal[b])
    );

    gsw_msi #(
      .BRIDGE(b)
    ) u_msi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hot_reset_i   (hot_reset[b]),
      .access_i      (access),
      .rd_o          (msi_rd),
      .ctl_i         (bridge_ctl[b]),
      .irq_i         (irq[b]),
      .req_o         (up_req[UP_SRC_MSI0+b]),
      .ready_i       (up_ready[UP_SRC_MSI0+b]),
      .intx_o        (bridge_intx[b])
    );

    if (b == UPSTREAM_PORT) begin : g_upstream
      assign ds_rd              = '0;
      assign acs[b]             = '0;
      assign contained[b]       = 1'b0;
      assign release_req[b]     = 1'b0;
      assign cpl_abort[b]       = 1'b0;
      assign dpc_err_cor[b]     = 1'b0;
      assign dpc_msg_trigger[b] = 1'b0;
      assign dpc_own_trigger[b] = '0;
      assign dpc_surprise_trigger[b] = 1'b0;
      assign slot_hold[b]       = 1'b0;
      assign irq[b]             = '0;
    end else begin : g_downstream
      cap_rd_t acs_rd;
      cap_rd_t dpc_rd;
      cap_rd_t slot_rd;

      gsw_acs u_acs (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .hot_reset_i   (hot_reset[b]),
        .access_i      (access),
        .rd_o          (acs_rd),
        .acs_o         (acs[b])
      );

      gsw_dpc #(
        .BRIDGE(b)
      ) u_dpc (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .hot_reset_i     (hot_reset[b]),
        .access_i        (access),
        .rd_o            (dpc_rd),
        .uncor_fatal_i   (uncor_fatal[b]),
        .uncor_nonfatal_i(uncor_nonfatal[b]),
        .rx_msg_i        (err_msg),
        .port_status_i   (port_status_i[b]),
        .surprise_down_i (port_err_i[b].surprise_down),
        .release_o       (release_req[b]),
        .port_empty_i    (port_empty_i[b]),
        .contained_o     (contained[b]),
        .cpl_abort_o     (cpl_abort[b]),
        .irq_o           (irq[b][IRQ_DPC]),
        .err_cor_o       (dpc_err_cor[b]),
        .msg_trigger_o   (dpc_msg_trigger[b]),
        .own_trigger_o   (dpc_own_trigger[b]),
        .surprise_trigger_o(dpc_surprise_trigger[b])
      );

      gsw_hotplug #(
        .BRIDGE(b)
      ) u_hotplug (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .hot_reset_i   (hot_reset[b]),
        .access_i      (access),
        .rd_o          (slot_rd),
        .presence_i    (presence[b-1]),
        .attn_button_i (attn_button[b-1]),
        .power_fault_i (power_fault[b-1]),
        .power_good_i  (power_good[b-1]),
        .power_en_o    (slot_power_en_o[b-1]),
        .attn_ind_o    (slot_attn_ind_o[b-1]),
        .power_ind_o   (slot_power_ind_o[b-1]),
        .port_status_i (port_status_i[b]),
        .link_hold_o   (slot_hold[b]),
        .irq_o         (irq[b][IRQ_HOTPLUG])
      );

      assign ds_rd = acs_rd | dpc_rd | slot_rd;
    end

    assign cap_rd[b] = aer_rd | msi_rd | ds_rd;

    always_comb begin
      route_o[b]                  = base_route[b];
      route_o[b].acs_src_valid    = acs[b].src_valid;
      route_o[b].acs_trans_block  = acs[b].trans_block;
      route_o[b].acs_req_redirect = acs[b].req_redirect;
      route_o[b].acs_cpl_redirect = acs[b].cpl_redirect;
      route_o[b].acs_upstream_fwd = acs[b].upstream_fwd;
    end
  end

  // --------------------------------------------------------------------------
  // Error messages and INTx aggregation
  // --------------------------------------------------------------------------
  gsw_err_msg u_err_msg (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .report_i     (err_report),
    .ctl_i        (bridge_ctl),
    .rx_msg_i     (err_msg),
    .msg_trigger_i(dpc_msg_trigger),
    .req_o        (up_req[UP_SRC_ERR]),
    .ready_i      (up_ready[UP_SRC_ERR]),
    .fwd_drop_o   (err_fwd_drop)
  );

  gsw_intx u_intx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .msg_i            (intx_msg),
    .bridge_intx_i    (bridge_intx),
    .clear_i          (intx_clear),
    .requester_id_i   (bridge_ctl[UPSTREAM_PORT].bridge_id),
    .upstream_active_i(upstream_active),
    .req_o            (up_req[UP_SRC_INTX]),
    .ready_i          (up_ready[UP_SRC_INTX])
  );

  // --------------------------------------------------------------------------
  // Internal completer and TLP source
  // --------------------------------------------------------------------------
  gsw_cfg_engine u_cfg_engine (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .int_rx_i            (int_rx_i),
    .int_rx_ready_o      (int_rx_ready_o),
    .route_i             (route_o),
    .cfg_rd_addr_o       (engine_rd_addr),
    .cfg_rd_data_i       (engine_rd_data),
    .cfg_wr_o            (engine_wr),
    .push_o              (int_push),
    .push_desc_o         (int_push_desc),
    .push_barrier_valid_o(int_push_barrier_valid),
    .push_barrier_o      (int_push_barrier),
    .push_full_i         (int_push_full),
    .push_active_i       (int_push_active),
    .err_msg_o           (err_msg),
    .intx_msg_o          (intx_msg),
    .msg_ur_o            (msg_ur),
    .port_status_i       (port_status_i),
    .cpl_abort_i         (cpl_abort),
    .pme_req_o           (up_req[UP_SRC_PME]),
    .pme_ready_i         (up_ready[UP_SRC_PME]),
    .event_o             (engine_event)
  );

  always_comb begin
    int_event              = engine_event;
    int_event.err_fwd_drop = err_fwd_drop;
  end

  gsw_tlp_gen #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_tlp_gen (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .push_i              (int_push),
    .push_desc_i         (int_push_desc),
    .push_barrier_valid_i(int_push_barrier_valid),
    .push_barrier_i      (int_push_barrier),
    .full_o              (int_push_full),
    .active_o            (int_push_active),
    .up_req_i            (up_req),
    .up_ready_o          (up_ready),
    .port_status_i       (port_status_i),
    .int_tx_o            (int_tx_gen),
    .int_tx_pop_i        (int_tx_pop_i),
    .cpl_drop_o          (int_drop),
    .copy_drop_o         (int_copy_drop),
    .up_drop_o           (int_up_drop)
  );

  // The buffer slice fences port 0's later writes until each copy is settled
  assign copy_settle = int_push_barrier_valid
                       && ((int_push != '0) || (engine_event.bcast_skip != '0));

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int_tx_o[p]             = int_tx_gen[p];
      int_tx_o[p].copy_settle = copy_settle;
      int_tx_o[p].copy_queued = int_push[p] && int_push_barrier_valid;
    end
  end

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
    .int_copy_drop_i   (int_copy_drop),
    .int_up_drop_i     (int_up_drop),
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
  `GSW_ASSERT(upstream_never_contained, !contained[UPSTREAM_PORT])

endmodule

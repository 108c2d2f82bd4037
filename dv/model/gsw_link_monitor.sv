// ============================================================================
// gsw_link_monitor.sv : PHY stream monitor feeding the reference model
// ============================================================================

module gsw_link_monitor
  import gsw_pkg::*;
  import gsw_model_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input phy_beat_t [NUM_PORTS-1:0]  phy_rx_i,
  input logic      [NUM_PORTS-1:0]  link_up_i,
  input phy_beat_t [NUM_PORTS-1:0]  phy_tx_o,
  input logic      [NUM_PORTS-1:0]  phy_tx_ready_i,
  input logic      [NUM_PORTS-1:0]  link_disable_o,
  input dl_state_e [NUM_PORTS-1:0]  dl_state_i,
  input logic                       s_axi_awvalid_i,
  input logic                       s_axi_awready_o,
  input logic      [15:0]           s_axi_awaddr_i,
  input logic                       s_axi_wvalid_i,
  input logic                       s_axi_wready_o,
  input logic      [31:0]           s_axi_wdata_i,
  input logic      [3:0]            s_axi_wstrb_i,
  input logic                       s_axi_bvalid_o,
  input logic                       s_axi_bready_i,
  input logic                       s_axi_arvalid_i,
  input logic                       s_axi_arready_o
);

  gsw_env env;

  initial begin
    env = get_env();
  end

  // Sampled on the falling edge, where every stream driven from the rising edge is stable
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        env.link_down(port);
      end
      env.counters_reset();
    end else begin
      env.cycle++;
      env.axi_handshakes(s_axi_awvalid_i && s_axi_awready_o && s_axi_wvalid_i && s_axi_wready_o,
                         s_axi_bvalid_o && s_axi_bready_i, s_axi_arvalid_i && s_axi_arready_o);
      if (s_axi_awvalid_i && s_axi_awready_o && s_axi_wvalid_i && s_axi_wready_o) begin
        env.axi_write_seen(s_axi_awaddr_i, s_axi_wdata_i, s_axi_wstrb_i);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        env.note_link_disable(port, link_disable_o[port]);
        env.switch_state(port, dl_state_i[port]);
        env.rx_beat(port, phy_rx_i[port], link_up_i[port]);
        env.tx_beat(port, phy_tx_o[port], phy_tx_ready_i[port], link_up_i[port]);
        if (link_disable_o[port]) begin
          env.link_disable_seen[port] = 1'b1;
        end
      end
    end
  end

endmodule

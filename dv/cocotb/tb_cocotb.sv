// ============================================================================
// tb_cocotb.sv : switch harness for the root complex test
// ============================================================================

`include "gsw_assert.svh"

// Flat signals of one port, so that the test reaches them by name
`define GSW_COCOTB_PORT(n)                                         \
  logic                  p``n``_rx_valid = 1'b0;                   \
  logic                  p``n``_rx_start = 1'b0;                   \
  logic                  p``n``_rx_end = 1'b0;                     \
  logic [2:0]            p``n``_rx_end_lane = '0;                  \
  logic [3:0]            p``n``_rx_dllp = '0;                      \
  logic [255:0]          p``n``_rx_data = '0;                      \
  logic                  p``n``_link_en = 1'b0;                    \
  logic                  p``n``_link_up = 1'b0;                    \
  logic                  p``n``_tx_ready = 1'b0;                   \
  logic                  p``n``_tx_fire;                           \
  logic                  p``n``_tx_valid;                          \
  logic                  p``n``_tx_start;                          \
  logic                  p``n``_tx_end;                            \
  logic [2:0]            p``n``_tx_end_lane;                       \
  logic                  p``n``_tx_nullify;                        \
  logic [3:0]            p``n``_tx_dllp;                           \
  logic [255:0]          p``n``_tx_data;                           \
  always @(posedge clk) begin                                      \
    p``n``_link_up  <= p``n``_link_en && !link_disable[n];         \
    p``n``_tx_ready <= pace[n];                                    \
  end                                                              \
  assign p``n``_tx_fire = p``n``_tx_valid && p``n``_tx_ready;        \
  assign phy_rx[n]   = {p``n``_rx_valid, p``n``_rx_start,           \
                        p``n``_rx_end, p``n``_rx_end_lane, 1'b0,    \
                        p``n``_rx_dllp, p``n``_rx_data};            \
  assign link_up[n]  = p``n``_link_up;                             \
  assign tx_ready[n] = p``n``_tx_ready;                            \
  assign p``n``_tx_valid    = phy_tx[n].valid;                     \
  assign p``n``_tx_start    = phy_tx[n].tlp_start;                 \
  assign p``n``_tx_end      = phy_tx[n].tlp_end;                   \
  assign p``n``_tx_end_lane = phy_tx[n].end_lane;                  \
  assign p``n``_tx_nullify  = phy_tx[n].nullify;                   \
  assign p``n``_tx_dllp     = phy_tx[n].dllp_valid;                \
  assign p``n``_tx_data     = phy_tx[n].data;

module tb_cocotb
  import gsw_pkg::*;
();

  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  wire phy_beat_t [NUM_PORTS-1:0] phy_rx;
  phy_beat_t      [NUM_PORTS-1:0] phy_tx;
  wire logic      [NUM_PORTS-1:0] link_up;
  wire logic      [NUM_PORTS-1:0] tx_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_PORTS-1:0] retrain_req;
  logic      [NUM_PORTS-1:0] link_disable;
  logic [NUM_DS_PORTS-1:0][1:0] attn_ind;
  logic [NUM_DS_PORTS-1:0][1:0] power_ind;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_DS_PORTS-1:0] power_en;
  logic [NUM_DS_PORTS-1:0] power_good = '0;

  // Transmit ready on 9 of 16 cycles, about the x4 Gen4 rate of 7.88 in 14.4
  logic [15:0]          pace_lfsr = 16'hACE1;
  logic [NUM_PORTS-1:0] pace;

  always @(posedge clk) begin
    pace_lfsr <= {pace_lfsr[14:0], pace_lfsr[15] ^ pace_lfsr[13] ^ pace_lfsr[12] ^ pace_lfsr[10]};
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pace
    assign pace[port] = {pace_lfsr[port], pace_lfsr[port+4], pace_lfsr[port+8],
                         pace_lfsr[(port+12)%16]} < 4'd9;
  end

  `GSW_COCOTB_PORT(0)
  `GSW_COCOTB_PORT(1)
  `GSW_COCOTB_PORT(2)
  `GSW_COCOTB_PORT(3)
  `GSW_COCOTB_PORT(4)
  `GSW_COCOTB_PORT(5)
  `GSW_COCOTB_PORT(6)
  `GSW_COCOTB_PORT(7)

  // --------------------------------------------------------------------------
  // Slots: cards present, power good a few cycles after power is enabled
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    power_good <= power_en;
  end

  // --------------------------------------------------------------------------
  // Switch
  // --------------------------------------------------------------------------
  gsw_top u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .phy_rx_i          (phy_rx),
    .link_up_i         (link_up),
    .phy_tx_o          (phy_tx),
    .phy_tx_ready_i    (tx_ready),
    .retrain_req_o     (retrain_req),
    .link_disable_o    (link_disable),
    .slot_presence_i   ('1),
    .slot_attn_button_i('0),
    .slot_power_fault_i('0),
    .slot_power_good_i (power_good),
    .slot_power_en_o   (power_en),
    .slot_attn_ind_o   (attn_ind),
    .slot_power_ind_o  (power_ind),
    .s_axi_awvalid_i   (1'b0),
    .s_axi_awready_o   (),
    .s_axi_awaddr_i    ('0),
    .s_axi_awprot_i    ('0),
    .s_axi_wvalid_i    (1'b0),
    .s_axi_wready_o    (),
    .s_axi_wdata_i     ('0),
    .s_axi_wstrb_i     ('0),
    .s_axi_bvalid_o    (),
    .s_axi_bready_i    (1'b1),
    .s_axi_bresp_o     (),
    .s_axi_arvalid_i   (1'b0),
    .s_axi_arready_o   (),
    .s_axi_araddr_i    ('0),
    .s_axi_arprot_i    ('0),
    .s_axi_rvalid_o    (),
    .s_axi_rready_i    (1'b1),
    .s_axi_rdata_o     (),
    .s_axi_rresp_o     ()
  );

endmodule

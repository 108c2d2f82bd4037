// ============================================================================
// gsw_partner_bfm.sv : link partner on the PHY beat interface
// ============================================================================

module gsw_partner_bfm
  import gsw_pkg::*;
  import gsw_tb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic       clk_i,
  input  logic       link_up_i,
  input  phy_beat_t  rx_beat_i,
  input  logic [4:0] rx_inject_i,
  input  logic       tx_take_i,
  output phy_beat_t  tx_beat_o
);

  initial tx_beat_o = '0;

  always @(posedge clk_i) begin
    phy_beat_t beat;
    if (partners[PORT] != null) begin
      partners[PORT].step(link_up_i === 1'b1, rx_beat_i, rx_inject_i, tx_take_i === 1'b1, beat);
      tx_beat_o <= beat;
    end
  end

endmodule

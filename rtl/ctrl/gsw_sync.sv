// ============================================================================
// gsw_sync.sv : two-flop synchronizer for board inputs
// ============================================================================

`include "gsw_assert.svh"

module gsw_sync #(
  parameter int unsigned WIDTH  = 1,
  parameter int unsigned STAGES = 2
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] data_i,
  output logic [WIDTH-1:0] data_o
);

  logic [STAGES-1:0][WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], data_i};
    end
  end

  assign data_o = sync_q[STAGES-1];

  `GSW_ASSERT_KNOWN(data_known, data_o)

endmodule

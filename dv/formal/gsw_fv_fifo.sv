// ============================================================================
// gsw_fv_fifo.sv : proof harness of the FIFO
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_fifo #(
  parameter int unsigned DEPTH = 3,
  parameter int unsigned WIDTH = 3,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             push_i,
  input logic [WIDTH-1:0] data_i,
  input logic             pop_i
);

  logic             full;
  logic [WIDTH-1:0] data;
  logic             empty;
  logic [CNT_W-1:0] count;

  // Reset first
  `GSW_FV_RESET_FIRST()

  // Connections the unit and its properties share
  `define FV_FIFO_PORTS \
    .clk_i  (clk_i), \
    .rst_ni (rst_ni), \
    .flush_i(flush_i), \
    .push_i (push_i), \
    .data_i (data_i), \
    .full_o (full), \
    .pop_i  (pop_i), \
    .data_o (data), \
    .empty_o(empty), \
    .count_o(count)

  gsw_fifo #(
    .DEPTH(DEPTH),
    .T    (logic [WIDTH-1:0])
  ) u_dut (
    `FV_FIFO_PORTS
  );

  gsw_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_props (
    `FV_FIFO_PORTS
  );

  `undef FV_FIFO_PORTS

endmodule

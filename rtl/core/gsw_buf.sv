// ============================================================================
// gsw_buf.sv : shared buffer, header store and accounting
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf
  import gsw_pkg::*;
  import gsw_core_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Ingress from the ports
  input  ing_cell_t    [NUM_PORTS-1:0]         ing_cell_i,
  input  ing_desc_t    [NUM_PORTS-1:0]         ing_desc_i,
  input  ing_end_t     [NUM_PORTS-1:0]         ing_end_i,
  output fc_release_t  [NUM_PORTS-1:0]         fc_release_o,

  // New entries and ingress progress per source
  output enq_t         [NUM_PORTS-1:0]         enq_o,
  output ing_prog_t    [NUM_PORTS-1:0]         prog_o,
  output ing_fin_t     [NUM_PORTS-1:0]         fin_o,

  // Header reads
  input  hdr_rd_req_t  [NUM_ENGINES-1:0]       hdr_rd_i,
  output logic         [NUM_ENGINES-1:0]       hdr_rd_gnt_o,
  output hdr_rd_rsp_t  [NUM_ENGINES-1:0]       hdr_rd_o,

  // Link reads
  input  cell_req_t    [NUM_ENGINES-1:0]       link_rd_i,
  output logic         [NUM_ENGINES-1:0]       link_rd_gnt_o,
  output link_rd_rsp_t [NUM_ENGINES-1:0]       link_rd_o,

  // Data reads
  input  cell_req_t    [NUM_PORTS-1:0]         cell_rd_i,
  output logic         [NUM_PORTS-1:0]         cell_rd_gnt_o,
  output cell_rd_rsp_t [NUM_PORTS-1:0]         cell_rd_o,

  // Release and discard
  input  free_req_t    [NUM_ENGINES-1:0]       free_i,
  input  discard_req_t [NUM_ENGINES-1:0]       discard_i,
  output logic         [NUM_ENGINES-1:0]       discard_ready_o,

  // Events
  output logic         [NUM_PORTS-1:0]         write_wait_o
);

endmodule

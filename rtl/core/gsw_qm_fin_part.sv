// ============================================================================
// gsw_qm_fin_part.sv : end status of one source partition
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm_fin_part
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Enqueues clear an entry, ingress ends set it
  input  logic                             clear_i,
  input  hdr_idx_t                         clear_idx_i,
  input  ing_fin_t                         fin_i,

  // Entry reads of the engines, answered in the same cycle
  input  hdr_idx_t   [NUM_ENGINES-1:0]     rd_idx_i,
  output fin_state_t [NUM_ENGINES-1:0]     rd_state_o
);

  logic [HDR_ENTRIES-1:0] done_q;
  logic [HDR_ENTRIES-1:0] bad_q;
  logic [HDR_ENTRIES-1:0] set_mask;
  logic [HDR_ENTRIES-1:0] clear_mask;
  logic [HDR_ENTRIES-1:0] bad_value;

  // --------------------------------------------------------------------------
  // Status bits
  // --------------------------------------------------------------------------
  // An entry is cleared by its enqueue, so a fin must not precede its enqueue.
  // A fin in the cycle of its own enqueue wins.
  assign set_mask   = fin_i.valid ? (HDR_ENTRIES'(1) << fin_i.idx) : '0;
  assign clear_mask = clear_i ? (HDR_ENTRIES'(1) << clear_idx_i) : '0;
  assign bad_value  = (fin_i.status != END_GOOD) ? set_mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      bad_q  <= '0;
    end else begin
      done_q <= (done_q & ~clear_mask) | set_mask;
      bad_q  <= (bad_q & ~(clear_mask | set_mask)) | bad_value;
    end
  end

  // --------------------------------------------------------------------------
  // Entry reads
  // --------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_rd
    assign rd_state_o[engine].done = done_q[rd_idx_i[engine]];
    assign rd_state_o[engine].bad  = bad_q[rd_idx_i[engine]];
  end

  `GSW_ASSERT_KNOWN(clear_known, clear_i)
  `GSW_ASSERT_KNOWN(fin_valid_known, fin_i.valid)
  `GSW_ASSERT(bad_only_when_done, (bad_q & ~done_q) == '0)

endmodule

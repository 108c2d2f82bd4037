// ============================================================================
// gsw_qm_fin.sv : ingress end status per header entry
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm_fin
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Enqueues clear an entry, ingress ends set it
  /* verilator lint_off UNUSEDSIGNAL */
  input  enq_t       [NUM_PORTS-1:0]       enq_i,  // descriptor unused
  /* verilator lint_on UNUSEDSIGNAL */
  input  ing_fin_t   [NUM_PORTS-1:0]       fin_i,

  // Queries of the engines, answered a cycle later
  input  fin_query_t [NUM_ENGINES-1:0]     fin_query_i,
  output fin_state_t [NUM_ENGINES-1:0]     fin_state_o
);

  hdr_idx_t   [NUM_ENGINES-1:0]                rd_idx;
  fin_state_t [NUM_PORTS-1:0][NUM_ENGINES-1:0] part_state;

  // --------------------------------------------------------------------------
  // Status per source partition
  // --------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_idx
    assign rd_idx[engine] = fin_query_i[engine].idx;

    `GSW_ASSERT_KNOWN(query_valid_known, fin_query_i[engine].valid)
  end

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    gsw_qm_fin_part u_part (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (enq_i[part].valid),
      .clear_idx_i(enq_i[part].idx),
      .fin_i      (fin_i[part]),
      .rd_idx_i   (rd_idx),
      .rd_state_o (part_state[part])
    );
  end

  // --------------------------------------------------------------------------
  // Answers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_o <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        fin_state_o[engine].done <= fin_query_i[engine].valid
                                 && part_state[fin_query_i[engine].src][engine].done;
        fin_state_o[engine].bad  <= part_state[fin_query_i[engine].src][engine].bad;
      end
    end
  end

endmodule

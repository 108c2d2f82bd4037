// ============================================================================
// gsw_qm_fin.sv : ingress end status per header entry
// ============================================================================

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

  // --------------------------------------------------------------------------
  // Status bits per partition
  // --------------------------------------------------------------------------
  // An entry is cleared by its enqueue, so a fin must not precede its enqueue.
  logic [NUM_PORTS-1:0][HDR_ENTRIES-1:0] done_q;
  logic [NUM_PORTS-1:0][HDR_ENTRIES-1:0] bad_q;

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    logic [HDR_ENTRIES-1:0] set_mask;
    logic [HDR_ENTRIES-1:0] clear_mask;
    logic [HDR_ENTRIES-1:0] bad_value;

    assign set_mask   = fin_i[part].valid ? (HDR_ENTRIES'(1) << fin_i[part].idx) : '0;
    assign clear_mask = enq_i[part].valid ? (HDR_ENTRIES'(1) << enq_i[part].idx) : '0;
    assign bad_value  = (fin_i[part].status != END_GOOD) ? set_mask : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[part] <= '0;
        bad_q[part]  <= '0;
      end else begin
        done_q[part] <= (done_q[part] & ~clear_mask) | set_mask;
        bad_q[part]  <= (bad_q[part] & ~(clear_mask | set_mask)) | bad_value;
      end
    end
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
                                 && done_q[fin_query_i[engine].src][fin_query_i[engine].idx];
        fin_state_o[engine].bad  <= bad_q[fin_query_i[engine].src][fin_query_i[engine].idx];
      end
    end
  end

endmodule

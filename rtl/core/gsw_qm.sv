// ============================================================================
// gsw_qm.sv : queue manager of the buffer-and-queue slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,

  // From the buffer
  input  enq_t           [NUM_PORTS-1:0]                            enq_i,
  input  ing_fin_t       [NUM_PORTS-1:0]                            fin_i,

  // Engines
  output qm_cand_array_t [NUM_ENGINES-1:0]                          cand_o,
  input  qm_sel_t        [NUM_ENGINES-1:0]                          issue_i,
  input  qm_sel_t        [NUM_ENGINES-1:0]                          retire_i,
  input  qm_rewind_t     [NUM_ENGINES-1:0]                          rewind_i,
  input  posted_ret_t    [NUM_ENGINES-1:0]                          posted_ret_i,
  input  order_cnt_t     [NUM_PORTS-1:0]                            fence_cnt_i,
  input  logic           [NUM_PORTS-1:0]                            settle_i,
  input  fin_query_t     [NUM_ENGINES-1:0]                          fin_query_i,
  output fin_state_t     [NUM_ENGINES-1:0]                          fin_state_o,
  output logic           [NUM_ENGINES-1:0]                          queues_empty_o,

  // Ordering counts
  output order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] enq_cnt_o,
  output order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] ret_cnt_o,
  output logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] id_uniform_o,
  output logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value_o
);

  // --------------------------------------------------------------------------
  // Ordering counts
  // --------------------------------------------------------------------------
  order_cnt_t [NUM_PORTS-1:0] enq_barrier;
  order_cnt_t                 bcast_cnt;

  gsw_qm_order u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enq_i        (enq_i),
    .enq_barrier_o(enq_barrier),
    .posted_ret_i (posted_ret_i),
    .settle_i     (settle_i),
    .bcast_cnt_o  (bcast_cnt),
    .enq_cnt_o    (enq_cnt_o),
    .ret_cnt_o    (ret_cnt_o),
    .id_uniform_o (id_uniform_o),
    .id_value_o   (id_value_o)
  );

  // --------------------------------------------------------------------------
  // Queue state per engine
  // --------------------------------------------------------------------------
  link_wr_t    [NUM_ENGINES-1:0][NUM_PORTS-1:0] engine_link_wr;
  link_fetch_t [NUM_ENGINES-1:0]                fetch;
  logic        [NUM_ENGINES-1:0]                fetch_gnt;
  qm_entry_t   [NUM_ENGINES-1:0]                fetch_data;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    order_cnt_t fence_cnt;
    order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0] engine_ret_cnt;
    order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0] engine_enq_cnt;

    for (genvar src = 0; src < NUM_PORTS; src++) begin : g_ret
      for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
        assign engine_ret_cnt[src][vc] = ret_cnt_o[src][engine][vc];
        assign engine_enq_cnt[src][vc] = enq_cnt_o[src][engine][vc];
      end
    end

    if (engine < NUM_PORTS) begin : g_port
      assign fence_cnt = fence_cnt_i[engine];
    end else begin : g_drain
      assign fence_cnt = '0;
    end

    gsw_qm_queues #(
      .ENGINE(engine)
    ) u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enq_i        (enq_i),
      .enq_barrier_i(enq_barrier),
      .link_wr_o    (engine_link_wr[engine]),
      .fetch_o      (fetch[engine]),
      .fetch_gnt_i  (fetch_gnt[engine]),
      .fetch_data_i (fetch_data[engine]),
      .cand_o       (cand_o[engine]),
      .issue_i      (issue_i[engine]),
      .retire_i     (retire_i[engine]),
      .rewind_i     (rewind_i[engine]),
      .ret_cnt_i    (engine_ret_cnt),
      .enq_cnt_i    (engine_enq_cnt),
      .fence_cnt_i  (fence_cnt),
      .bcast_cnt_i  (bcast_cnt),
      .empty_o      (queues_empty_o[engine])
    );
  end

  // --------------------------------------------------------------------------
  // Link stores
  // --------------------------------------------------------------------------
  gsw_qm_link u_link (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .link_wr_i   (engine_link_wr),
    .fetch_i     (fetch),
    .fetch_gnt_o (fetch_gnt),
    .fetch_data_o(fetch_data)
  );

  // --------------------------------------------------------------------------
  // Ingress end status
  // --------------------------------------------------------------------------
  gsw_qm_fin u_fin (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enq_i      (enq_i),
    .fin_i      (fin_i),
    .fin_query_i(fin_query_i),
    .fin_state_o(fin_state_o)
  );

endmodule

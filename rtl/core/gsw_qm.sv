// ============================================================================
// gsw_qm.sv : queue manager with link stores and end status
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

  localparam int unsigned ENGINE_W = $clog2(NUM_ENGINES);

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
  // Link store per source partition
  // --------------------------------------------------------------------------
  logic      [NUM_PORTS-1:0][NUM_ENGINES-1:0] part_req;
  logic      [NUM_PORTS-1:0][NUM_ENGINES-1:0] part_gnt;
  logic      [NUM_PORTS-1:0][ENGINE_W-1:0]    part_gnt_idx;
  logic      [NUM_PORTS-1:0]                  part_gnt_valid;
  qm_entry_t [NUM_PORTS-1:0]                  part_rd_data;
  port_id_t  [NUM_ENGINES-1:0]                fetch_src_q;

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    link_wr_t  part_wr;
    hdr_idx_t  rd_addr;

    // Only the destination engine of an enqueue writes
    always_comb begin
      part_wr = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        part_wr = part_wr | engine_link_wr[engine][part];
      end
    end

    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_req
      assign part_req[part][engine] = fetch[engine].valid && (fetch[engine].src == PORT_W'(part));
    end

    gsw_rr_arb #(
      .N(NUM_ENGINES)
    ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (part_req[part]),
      .advance_i  (1'b1),
      .gnt_o      (part_gnt[part]),
      .gnt_idx_o  (part_gnt_idx[part]),
      .gnt_valid_o(part_gnt_valid[part])
    );

    assign rd_addr = fetch[part_gnt_idx[part]].addr;

    gsw_ram_1r1w #(
      .DEPTH(HDR_ENTRIES),
      .WIDTH(QM_ENTRY_W)
    ) u_link_store (
      .clk_i    (clk_i),
      .wr_en_i  (part_wr.valid),
      .wr_addr_i(part_wr.addr),
      .wr_data_i(part_wr.next),
      .rd_en_i  (part_gnt_valid[part]),
      .rd_addr_i(rd_addr),
      .rd_data_o(part_rd_data[part])
    );

    logic [NUM_ENGINES-1:0] writer;

    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_writer
      assign writer[engine] = engine_link_wr[engine][part].valid;
    end

    `GSW_ASSERT(one_link_writer, $onehot0(writer))
  end

  // Each engine asks one partition at a time, so it is granted at most once
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fetch_gnt[engine]  = part_gnt[fetch[engine].src][engine];
      fetch_data[engine] = part_rd_data[fetch_src_q[engine]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_src_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (fetch_gnt[engine]) begin
          fetch_src_q[engine] <= fetch[engine].src;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ingress end status per header entry
  // --------------------------------------------------------------------------
  // An entry is cleared by its enqueue, so a fin must not precede its enqueue.
  logic [NUM_PORTS-1:0][HDR_ENTRIES-1:0] fin_done_q;
  logic [NUM_PORTS-1:0][HDR_ENTRIES-1:0] fin_bad_q;

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_fin
    logic [HDR_ENTRIES-1:0] set_mask;
    logic [HDR_ENTRIES-1:0] clear_mask;
    logic [HDR_ENTRIES-1:0] bad_value;

    assign set_mask   = fin_i[part].valid ? (HDR_ENTRIES'(1) << fin_i[part].idx) : '0;
    assign clear_mask = enq_i[part].valid ? (HDR_ENTRIES'(1) << enq_i[part].idx) : '0;
    assign bad_value  = (fin_i[part].status != END_GOOD) ? set_mask : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fin_done_q[part] <= '0;
        fin_bad_q[part]  <= '0;
      end else begin
        fin_done_q[part] <= (fin_done_q[part] & ~clear_mask) | set_mask;
        fin_bad_q[part]  <= (fin_bad_q[part] & ~(clear_mask | set_mask)) | bad_value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_o <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        fin_state_o[engine].done <= fin_query_i[engine].valid
                                 && fin_done_q[fin_query_i[engine].src][fin_query_i[engine].idx];
        fin_state_o[engine].bad  <= fin_bad_q[fin_query_i[engine].src][fin_query_i[engine].idx];
      end
    end
  end

endmodule

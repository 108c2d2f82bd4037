// ============================================================================
// gsw_core.sv : buffer and queue slice
// ============================================================================

`include "gsw_assert.svh"

module gsw_core
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // Ingress from the ports
  input  ing_cell_t    [NUM_PORTS-1:0] ing_cell_i,
  input  ing_desc_t    [NUM_PORTS-1:0] ing_desc_i,
  input  ing_end_t     [NUM_PORTS-1:0] ing_end_i,
  output fc_release_t  [NUM_PORTS-1:0] fc_release_o,

  // Egress to the ports
  output egr_xfer_t    [NUM_PORTS-1:0] egr_xfer_o,
  input  logic         [NUM_PORTS-1:0] egr_ready_i,
  input  egr_done_t    [NUM_PORTS-1:0] egr_done_i,
  input  fc_limit_t    [NUM_PORTS-1:0] fc_limit_i,
  input  port_status_t [NUM_PORTS-1:0] port_status_i,
  input  logic         [NUM_PORTS-1:0] port_contained_i,
  input  logic         [NUM_PORTS-1:0] port_release_i,
  output logic         [NUM_PORTS-1:0] port_empty_o,

  // Internal function
  output int_rx_t                      int_rx_o,
  input  logic                         int_rx_ready_i,
  input  int_tx_t      [NUM_PORTS-1:0] int_tx_i,
  output logic         [NUM_PORTS-1:0] int_tx_pop_o,

  // Management
  input  arb_cfg_t     [NUM_PORTS-1:0] arb_cfg_i,
  output core_count_t  [NUM_PORTS-1:0] count_o
);

  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------
  enq_t         [NUM_PORTS-1:0]   enq;
  ing_prog_t    [NUM_PORTS-1:0]   prog;
  ing_fin_t     [NUM_PORTS-1:0]   fin;
  hdr_rd_req_t  [NUM_ENGINES-1:0] hdr_rd_req;
  logic         [NUM_ENGINES-1:0] hdr_rd_gnt;
  hdr_rd_rsp_t  [NUM_ENGINES-1:0] hdr_rd_rsp;
  cell_req_t    [NUM_ENGINES-1:0] link_rd_req;

  // The drain never chases links, so its link read answers are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_ENGINES-1:0] link_rd_gnt;
  link_rd_rsp_t [NUM_ENGINES-1:0] link_rd_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_req_t    [NUM_PORTS-1:0]   cell_rd_req;
  logic         [NUM_PORTS-1:0]   cell_rd_gnt;
  cell_rd_rsp_t [NUM_PORTS-1:0]   cell_rd_rsp;
  free_req_t    [NUM_ENGINES-1:0] free_req;
  discard_req_t [NUM_ENGINES-1:0] discard_req;
  logic         [NUM_ENGINES-1:0] discard_ready;
  logic         [NUM_PORTS-1:0]   write_wait;

  gsw_buf u_buf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ing_cell_i     (ing_cell_i),
    .ing_desc_i     (ing_desc_i),
    .ing_end_i      (ing_end_i),
    .fc_release_o   (fc_release_o),
    .enq_o          (enq),
    .prog_o         (prog),
    .fin_o          (fin),
    .hdr_rd_i       (hdr_rd_req),
    .hdr_rd_gnt_o   (hdr_rd_gnt),
    .hdr_rd_o       (hdr_rd_rsp),
    .link_rd_i      (link_rd_req),
    .link_rd_gnt_o  (link_rd_gnt),
    .link_rd_o      (link_rd_rsp),
    .cell_rd_i      (cell_rd_req),
    .cell_rd_gnt_o  (cell_rd_gnt),
    .cell_rd_o      (cell_rd_rsp),
    .free_i         (free_req),
    .discard_i      (discard_req),
    .discard_ready_o(discard_ready),
    .write_wait_o   (write_wait)
  );

  // --------------------------------------------------------------------------
  // Queue manager
  // --------------------------------------------------------------------------
  qm_cand_array_t [NUM_ENGINES-1:0] cand;
  qm_sel_t        [NUM_ENGINES-1:0] issue;
  qm_sel_t        [NUM_ENGINES-1:0] retire;
  qm_rewind_t     [NUM_ENGINES-1:0] rewind;
  posted_ret_t    [NUM_ENGINES-1:0] posted_ret;
  fin_query_t     [NUM_ENGINES-1:0] fin_query;
  fin_state_t     [NUM_ENGINES-1:0] fin_state;
  logic           [NUM_ENGINES-1:0] queues_empty;
  order_cnt_t     [NUM_PORTS-1:0]   fence_cnt;
  logic           [NUM_PORTS-1:0]   settle;
  order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]       enq_cnt;
  order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]       ret_cnt;
  logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]       id_uniform;
  logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value;

  gsw_qm u_qm (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enq_i       (enq),
    .fin_i       (fin),
    .cand_o      (cand),
    .issue_i     (issue),
    .retire_i    (retire),
    .rewind_i    (rewind),
    .posted_ret_i(posted_ret),
    .fence_cnt_i (fence_cnt),
    .settle_i    (settle),
    .fin_query_i (fin_query),
    .fin_state_o (fin_state),
    .queues_empty_o(queues_empty),
    .enq_cnt_o   (enq_cnt),
    .ret_cnt_o   (ret_cnt),
    .id_uniform_o(id_uniform),
    .id_value_o  (id_value)
  );

  // Counts seen by each engine, indexed by source and VC
  order_cnt_t [NUM_ENGINES-1:0][NUM_PORTS-1:0][NUM_VCS-1:0]       engine_ret_cnt;
  order_cnt_t [NUM_ENGINES-1:0][NUM_PORTS-1:0][NUM_VCS-1:0]       engine_enq_cnt;
  logic       [NUM_ENGINES-1:0][NUM_PORTS-1:0][NUM_VCS-1:0]       engine_id_uniform;
  logic       [NUM_ENGINES-1:0][NUM_PORTS-1:0][NUM_VCS-1:0][15:0] engine_id_value;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          engine_ret_cnt[engine][src][vc]    = ret_cnt[src][engine][vc];
          engine_enq_cnt[engine][src][vc]    = enq_cnt[src][engine][vc];
          engine_id_uniform[engine][src][vc] = id_uniform[src][engine][vc];
          engine_id_value[engine][src][vc]   = id_value[src][engine][vc];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Written counts of closed lists
  // --------------------------------------------------------------------------
  cell_cnt_t [NUM_PORTS-1:0] end_cells;

  gsw_egr_end u_end (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .prog_i      (prog),
    .hdr_rd_i    (hdr_rd_req[NUM_PORTS-1:0]),
    .hdr_rd_gnt_i(hdr_rd_gnt[NUM_PORTS-1:0]),
    .end_o       (end_cells)
  );

  // --------------------------------------------------------------------------
  // Egress engines
  // --------------------------------------------------------------------------
  handoff_t [NUM_PORTS-1:0] handoff;
  logic     [NUM_PORTS-1:0] handoff_ready;
  logic     [NUM_PORTS-1:0] flush_q;
  logic     [NUM_PORTS-1:0] flush_next;
  logic     [NUM_PORTS-1:0] contained_q;
  logic     [NUM_PORTS-1:0] engine_idle;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      flush_next[port] = (port_status_i[port].dl_state != DL_ACTIVE) || port_contained_i[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= '1;
      contained_q <= '0;
    end else begin
      flush_q     <= flush_next;
      contained_q <= port_contained_i;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    logic                rec_push;
    egr_rec_t            rec;
    logic [INFLIGHT_W:0] rec_count;
    logic                freeze;
    logic                freeze_start;
    credit_ret_t         credit_ret;
    logic                int_clear;
    logic [5:0]          credit_stall;
    logic                posted_drop;
    logic                cpl_drop;

    gsw_egr_sched #(
      .PORT(port)
    ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (cand[port]),
      .ret_cnt_i     (engine_ret_cnt[port]),
      .enq_cnt_i     (engine_enq_cnt[port]),
      .id_uniform_i  (engine_id_uniform[port]),
      .id_value_i    (engine_id_value[port]),
      .issue_o       (issue[port]),
      .int_tx_i      (int_tx_i[port]),
      .int_clear_i   (int_clear),
      .fc_limit_i    (fc_limit_i[port]),
      .arb_cfg_i     (arb_cfg_i[port]),
      .flush_i       (flush_q[port]),
      .flush_next_i  (flush_next[port]),
      .rec_count_i   (rec_count),
      .freeze_i      (freeze),
      .freeze_start_i(freeze_start),
      .rec_push_o    (rec_push),
      .rec_o         (rec),
      .credit_ret_i  (credit_ret),
      .credit_stall_o(credit_stall)
    );

    gsw_egr_read u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_push_i     (rec_push),
      .rec_i          (rec),
      .rec_count_o    (rec_count),
      .freeze_o       (freeze),
      .freeze_start_o (freeze_start),
      .credit_ret_o   (credit_ret),
      .int_clear_o    (int_clear),
      .retire_o       (retire[port]),
      .rewind_o       (rewind[port]),
      .posted_ret_o   (posted_ret[port]),
      .fin_query_o    (fin_query[port]),
      .fin_state_i    (fin_state[port]),
      .prog_i         (prog),
      .end_i          (end_cells[port]),
      .hdr_rd_o       (hdr_rd_req[port]),
      .hdr_rd_gnt_i   (hdr_rd_gnt[port]),
      .hdr_rd_i       (hdr_rd_rsp[port]),
      .link_rd_o      (link_rd_req[port]),
      .link_rd_gnt_i  (link_rd_gnt[port]),
      .link_rd_i      (link_rd_rsp[port]),
      .cell_rd_o      (cell_rd_req[port]),
      .cell_rd_gnt_i  (cell_rd_gnt[port]),
      .cell_rd_i      (cell_rd_rsp[port]),
      .free_o         (free_req[port]),
      .discard_o      (discard_req[port]),
      .discard_ready_i(discard_ready[port]),
      .egr_xfer_o     (egr_xfer_o[port]),
      .egr_ready_i    (egr_ready_i[port]),
      .egr_done_i     (egr_done_i[port]),
      .flush_i        (flush_q[port]),
      .flush_next_i   (flush_next[port]),
      .contained_i    (contained_q[port]),
      .vc_ready_i     (fc_limit_i[port].vc_ready),
      .int_tx_i       (int_tx_i[port]),
      .int_tx_pop_o   (int_tx_pop_o[port]),
      .handoff_o      (handoff[port]),
      .handoff_ready_i(handoff_ready[port]),
      .posted_drop_o  (posted_drop),
      .cpl_drop_o     (cpl_drop),
      .idle_o         (engine_idle[port])
    );

    always_comb begin
      count_o[port].credit_stall = credit_stall;
      count_o[port].posted_drop  = posted_drop;
      count_o[port].cpl_drop     = cpl_drop;
      count_o[port].write_wait   = write_wait[port];
    end
  end

  // --------------------------------------------------------------------------
  // Empty egress ports
  // --------------------------------------------------------------------------
  // Release and link return wait only for the entries routed to the port
  // before the last LinkUp fall or release request.
  logic [NUM_PORTS-1:0] int_pending;
  logic [NUM_PORTS-1:0] port_queues_empty;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      int_pending[port]       = int_tx_i[port].valid;
      port_queues_empty[port] = queues_empty[port];
    end
  end

  gsw_egr_epoch u_epoch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ing_desc_i    (ing_desc_i),
    .enq_i         (enq),
    .retire_i      (retire[NUM_PORTS-1:0]),
    .queues_empty_i(port_queues_empty),
    .port_status_i (port_status_i),
    .release_i     (port_release_i),
    .int_pending_i (int_pending),
    .drained_o     (port_empty_o)
  );

  // A port's wait can end while its read engine still holds newer records
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_empty_cover
    `GSW_COVER(empty_while_engine_busy, port_empty_o[port] && !engine_idle[port])
  end

  // --------------------------------------------------------------------------
  // Internal drain
  // --------------------------------------------------------------------------
  localparam int unsigned DRAIN = NUM_PORTS;

  order_cnt_t [NUM_PORTS-1:0] up_posted_cnt;
  order_cnt_t [NUM_PORTS-1:0] up_retired_cnt;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      up_posted_cnt[port]  = enq_cnt[UPSTREAM_PORT][port][0];
      up_retired_cnt[port] = ret_cnt[UPSTREAM_PORT][port][0];
    end
  end

  gsw_int_drain u_drain (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cand_i         (cand[DRAIN]),
    .ret_cnt_i      (engine_ret_cnt[DRAIN]),
    .enq_cnt_i      (engine_enq_cnt[DRAIN]),
    .id_uniform_i   (engine_id_uniform[DRAIN]),
    .id_value_i     (engine_id_value[DRAIN]),
    .up_posted_cnt_i (up_posted_cnt),
    .up_retired_cnt_i(up_retired_cnt),
    .up_enq_i       (enq[UPSTREAM_PORT]),
    .issue_o        (issue[DRAIN]),
    .retire_o       (retire[DRAIN]),
    .posted_ret_o   (posted_ret[DRAIN]),
    .handoff_i      (handoff),
    .handoff_ready_o(handoff_ready),
    .hdr_rd_o       (hdr_rd_req[DRAIN]),
    .hdr_rd_gnt_i   (hdr_rd_gnt[DRAIN]),
    .hdr_rd_i       (hdr_rd_rsp[DRAIN]),
    .fin_query_o    (fin_query[DRAIN]),
    .fin_state_i    (fin_state[DRAIN]),
    .discard_o      (discard_req[DRAIN]),
    .discard_ready_i(discard_ready[DRAIN]),
    .int_rx_o       (int_rx_o),
    .int_rx_ready_i (int_rx_ready_i),
    .int_tx_i       (int_tx_i),
    .port_status_i  (port_status_i),
    .int_tx_pop_i   (int_tx_pop_o),
    .fence_cnt_o    (fence_cnt),
    .settle_o       (settle)
  );

  // The drain reads headers only and walks lists to free them
  assign rewind[DRAIN]      = '0;
  assign link_rd_req[DRAIN] = '0;
  assign free_req[DRAIN]    = '0;

  `GSW_ASSERT_KNOWN(egress_valid_known, egr_xfer_o[0].valid)
  `GSW_ASSERT_KNOWN(int_rx_valid_known, int_rx_o.valid)

endmodule

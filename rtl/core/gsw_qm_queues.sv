// ============================================================================
// gsw_qm_queues.sv : queue pointers and successors of one engine
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm_queues
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
#(
  parameter int unsigned ENGINE = 0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // Enqueues and link store writes per source
  input  enq_t        [NUM_PORTS-1:0]     enq_i,
  input  order_cnt_t  [NUM_PORTS-1:0]     enq_barrier_i,
  output link_wr_t    [NUM_PORTS-1:0]     link_wr_o,

  // Successor fetch from the link stores
  output link_fetch_t                     fetch_o,
  input  logic                            fetch_gnt_i,
  input  qm_entry_t                       fetch_data_i,

  // Scheduler side
  output qm_cand_array_t                  cand_o,
  input  qm_sel_t                         issue_i,
  input  qm_sel_t                         retire_i,
  input  qm_rewind_t                      rewind_i,

  // Posted requests retired and enqueued towards this engine, per source and VC
  input  order_cnt_t  [NUM_PORTS-1:0][NUM_VCS-1:0] ret_cnt_i,
  input  order_cnt_t  [NUM_PORTS-1:0][NUM_VCS-1:0] enq_cnt_i,

  // Broadcasts settled for this port and copied broadcasts enqueued, which
  // open port 0's posted queue
  /* verilator lint_off UNUSEDSIGNAL */
  input  order_cnt_t                      fence_cnt_i,  // unused by port 0 and the drain
  input  order_cnt_t                      bcast_cnt_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // No entry in any queue of this engine
  output logic                            empty_o
);

  typedef enum logic [1:0] {
    CAND_NONE  = 2'd0,
    CAND_VALID = 2'd1,
    CAND_FETCH = 2'd2,
    CAND_WAIT  = 2'd3
  } cand_state_e;

  typedef logic [QUEUE_W-1:0] queue_idx_t;

  // Port 0's posted queue on VC0, held behind broadcast copies
  localparam int unsigned FENCE_VC    = 0;
  localparam int unsigned FENCE_QUEUE = (UPSTREAM_PORT * NUM_VCS + FENCE_VC) * NUM_CLASSES
                                        + int'(CLASS_P);

  function automatic queue_idx_t queue_of(port_id_t src, vc_id_t vc, tlp_class_e cls);
    return QUEUE_W'((int'(src) * NUM_VCS + int'(vc)) * NUM_CLASSES + int'(cls));
  endfunction

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  logic        [QCOUNT_W-1:0] count_q  [NUM_QUEUES];
  logic        [ISSUED_W-1:0] issued_q [NUM_QUEUES];
  cand_state_e                state_q  [NUM_QUEUES];
  hdr_idx_t                   tail_q   [NUM_QUEUES];
  hdr_idx_t                   last_q   [NUM_QUEUES];
  qm_entry_t                  cand_q   [NUM_QUEUES];

  // --------------------------------------------------------------------------
  // Enqueue decode
  // --------------------------------------------------------------------------
  logic      [NUM_QUEUES-1:0] enq_hit;
  qm_entry_t [NUM_PORTS-1:0]  enq_entry;
  queue_idx_t [NUM_PORTS-1:0] enq_queue;
  logic      [NUM_PORTS-1:0]  enq_mine;

  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_enq
    assign enq_mine[src]  = enq_i[src].valid && (enq_i[src].desc.dest == DEST_W'(ENGINE));
    assign enq_queue[src] = queue_of(PORT_W'(src), enq_i[src].desc.egr_vc, enq_i[src].desc.cls);

    assign enq_entry[src].idx          = enq_i[src].idx;
    assign enq_entry[src].data_credits = enq_i[src].desc.data_credits;
    assign enq_entry[src].barrier      = enq_barrier_i[src];
    assign enq_entry[src].relaxed      = enq_i[src].desc.relaxed;
    assign enq_entry[src].id_ordered   = enq_i[src].desc.id_ordered;
    assign enq_entry[src].order_id     = enq_i[src].desc.order_id;

    // Link the new entry behind the current tail. Fields stay zero when idle
    // because the link store ORs the writes of all engines.
    always_comb begin
      link_wr_o[src] = '0;
      if (enq_mine[src] && (count_q[enq_queue[src]] != '0)) begin
        link_wr_o[src].valid = 1'b1;
        link_wr_o[src].addr  = tail_q[enq_queue[src]];
        link_wr_o[src].next  = enq_entry[src];
      end
    end

    if (ENGINE == src) begin : g_no_self
      `GSW_ASSERT(no_enqueue_to_self, !enq_mine[src])
    end
  end

  always_comb begin
    enq_hit = '0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (enq_mine[src]) begin
        enq_hit[enq_queue[src]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scheduler events
  // --------------------------------------------------------------------------
  queue_idx_t issue_queue;
  logic       issue_needs_fetch;

  assign issue_queue = queue_of(issue_i.src, issue_i.vc, issue_i.cls);

  // Formed from the per-queue compares, not from a wide select of the counts
  logic [NUM_QUEUES-1:0] issue_follows;
  hdr_idx_t [NUM_QUEUES-1:0] issue_idx_hit;
  hdr_idx_t              issue_idx;

  always_comb begin
    issue_idx = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      issue_idx = issue_idx | issue_idx_hit[queue];
    end
  end

  assign issue_needs_fetch = |issue_follows;

  // --------------------------------------------------------------------------
  // Successor fetch
  // --------------------------------------------------------------------------
  link_fetch_t         fetch_q;
  queue_idx_t          fetch_queue_q;
  logic                rsp_valid_q;
  queue_idx_t          rsp_queue_q;
  logic                fetch_free;
  logic [NUM_QUEUES-1:0] retry_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] retry_gnt;  // index output is used instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_W-1:0]  retry_idx;
  logic                retry_valid;
  logic                retry_take;
  link_fetch_t         retry_q;
  queue_idx_t          retry_queue_q;
  logic                fetch_granted;

  // A held request stays until it is granted, even when its queue has been
  // rewound meanwhile, so the request to the link stores comes from a
  // register. Its answer is taken only by a queue that still waits for the
  // successor of that same entry.
  assign fetch_granted = fetch_q.valid && fetch_gnt_i;
  assign fetch_free    = !fetch_q.valid || fetch_gnt_i;
  assign fetch_o       = fetch_q;

  // A retry is chosen a cycle before it is requested, so the round robin
  // over the queues and the select of the link address end in a register.
  // A retry that went stale meanwhile, because its queue was rewound, is
  // granted and then matches no waiting slot.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      retry_req[queue] = (state_q[queue] == CAND_FETCH)
                      && !(fetch_q.valid && (fetch_queue_q == QUEUE_W'(queue)))
                      && !(retry_q.valid && (retry_queue_q == QUEUE_W'(queue)));
    end
  end

  assign retry_take = retry_valid && (!retry_q.valid || (fetch_free && !issue_needs_fetch));

  gsw_rr_arb #(
    .N(NUM_QUEUES)
  ) u_retry_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (retry_req),
    .advance_i  (retry_take),
    .gnt_o      (retry_gnt),
    .gnt_idx_o  (retry_idx),
    .gnt_valid_o(retry_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q       <= '0;
      fetch_queue_q <= '0;
      retry_q       <= '0;
      retry_queue_q <= '0;
      rsp_valid_q   <= 1'b0;
      rsp_queue_q   <= '0;
    end else begin
      rsp_valid_q <= fetch_granted;
      if (fetch_granted) begin
        rsp_queue_q <= fetch_queue_q;
      end

      if (fetch_free) begin
        if (issue_needs_fetch) begin
          fetch_q.valid <= 1'b1;
          fetch_q.src   <= issue_i.src;
          fetch_q.addr  <= issue_idx;
          fetch_queue_q <= issue_queue;
        end else if (retry_q.valid) begin
          fetch_q       <= retry_q;
          fetch_queue_q <= retry_queue_q;
        end else begin
          fetch_q.valid <= 1'b0;
        end
      end

      if (retry_take) begin
        retry_q.valid <= 1'b1;
        retry_q.src   <= QUEUE_SRC[retry_idx];
        retry_q.addr  <= last_q[retry_idx];
        retry_queue_q <= retry_idx;
      end else if (fetch_free && !issue_needs_fetch) begin
        retry_q.valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-queue update
  // --------------------------------------------------------------------------
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    localparam int unsigned SRC = queue / (NUM_VCS * NUM_CLASSES);
    localparam int unsigned VC  = (queue / NUM_CLASSES) % NUM_VCS;
    localparam int unsigned CLS = queue % NUM_CLASSES;

    logic do_enq;
    logic do_issue;
    logic do_retire;
    logic do_rewind;
    logic do_grant;
    logic do_rsp;
    logic succ_follows;

    // Events are decoded from their fields, so no index adder sits behind
    // the scheduler's issue register
    function automatic logic names_queue(port_id_t src, vc_id_t vc, tlp_class_e cls);
      return (src == PORT_W'(SRC)) && (vc == VC_W'(VC)) && (cls == tlp_class_e'(CLS));
    endfunction

    assign do_enq    = enq_hit[queue];
    assign do_issue  = issue_i.valid && names_queue(issue_i.src, issue_i.vc, issue_i.cls);
    assign do_retire = retire_i.valid && names_queue(retire_i.src, retire_i.vc, retire_i.cls);
    assign do_rewind = rewind_i.valid && names_queue(rewind_i.src, rewind_i.vc, rewind_i.cls);
    assign do_grant  = fetch_granted && (fetch_queue_q == QUEUE_W'(queue))
                    && (state_q[queue] == CAND_FETCH) && (fetch_q.addr == last_q[queue]);
    assign do_rsp    = rsp_valid_q && (rsp_queue_q == QUEUE_W'(queue));

    // Another entry already sits behind the one being issued
    assign succ_follows         = count_q[queue] > QCOUNT_W'(issued_q[queue]) + 1'b1;
    assign issue_follows[queue] = do_issue && succ_follows;
    assign issue_idx_hit[queue] = do_issue ? cand_q[queue].idx : '0;

    // A waiting candidate whose barrier is met takes the retired count as its
    // barrier, so that it stays met however many posted requests pass it
    logic refresh;

    assign refresh = (CLS != int'(CLASS_P)) && (state_q[queue] == CAND_VALID)
                  && !barrier_unmet(cand_q[queue].barrier, ret_cnt_i[SRC][VC],
                                    enq_cnt_i[SRC][VC]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[queue]  <= '0;
        issued_q[queue] <= '0;
        state_q[queue]  <= CAND_NONE;
        tail_q[queue]   <= '0;
        last_q[queue]   <= '0;
        cand_q[queue]   <= '0;
      end else begin
        // Occupancy
        count_q[queue]  <= count_q[queue] + QCOUNT_W'(do_enq) - QCOUNT_W'(do_retire);
        issued_q[queue] <= issued_q[queue] + ISSUED_W'(do_issue)
                         - ISSUED_W'(do_retire) - ISSUED_W'(do_rewind);
        if (do_enq) begin
          tail_q[queue] <= enq_entry[SRC].idx;
        end

        // Candidate, oldest source first: rewind, issue, fetch, enqueue
        if (do_rewind) begin
          state_q[queue] <= CAND_VALID;
          cand_q[queue]  <= rewind_i.entry;
        end else if (do_issue) begin
          last_q[queue] <= cand_q[queue].idx;
          if (succ_follows) begin
            state_q[queue] <= CAND_FETCH;
          end else if (do_enq) begin
            state_q[queue] <= CAND_VALID;
            cand_q[queue]  <= enq_entry[SRC];
          end else begin
            state_q[queue] <= CAND_NONE;
          end
        end else if (do_grant) begin
          state_q[queue] <= CAND_WAIT;
        end else if (do_rsp && (state_q[queue] == CAND_WAIT)) begin
          state_q[queue] <= CAND_VALID;
          cand_q[queue]  <= fetch_data_i;
        end else if (do_enq && (state_q[queue] == CAND_NONE)) begin
          state_q[queue] <= CAND_VALID;
          cand_q[queue]  <= enq_entry[SRC];
        end else if (refresh) begin
          cand_q[queue].barrier <= ret_cnt_i[SRC][VC];
        end
      end
    end

    // Broadcast fence
    logic fence_open;

    if ((ENGINE != UPSTREAM_PORT) && (ENGINE < NUM_PORTS) && (queue == FENCE_QUEUE))
    begin : g_fence
      order_cnt_t next_tag;
      logic       fence_open_q;

      // Tag of the candidate of the next cycle, in the priority of the update above
      always_comb begin
        next_tag = cand_q[queue].barrier;
        if (do_rewind) begin
          next_tag = rewind_i.entry.barrier;
        end else if (do_issue) begin
          next_tag = enq_entry[SRC].barrier;
        end else if (do_rsp && (state_q[queue] == CAND_WAIT)) begin
          next_tag = fetch_data_i.barrier;
        end else if (do_enq && (state_q[queue] == CAND_NONE)) begin
          next_tag = enq_entry[SRC].barrier;
        end
      end

      // The settled count is taken a cycle early, which can only hold the
      // fence a cycle longer, because it never decreases. The tag is judged
      // like a barrier so that the compare survives the 12-bit wrap.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fence_open_q <= 1'b0;
        end else begin
          fence_open_q <= !barrier_unmet(next_tag, fence_cnt_i, bcast_cnt_i);
        end
      end

      assign fence_open = fence_open_q;

      `GSW_ASSERT(fence_open_at_issue, !do_issue || fence_open_q)
      `GSW_ASSERT(fence_stays_open,
                  fence_open_q && (state_q[queue] == CAND_VALID) && !do_issue && !do_rewind
                  |=> fence_open_q)
      `GSW_COVER(fence_holds, (state_q[queue] == CAND_VALID) && !fence_open_q)
    end else begin : g_no_fence
      assign fence_open = 1'b1;
    end

    assign cand_o[SRC][(queue / NUM_CLASSES) % NUM_VCS][queue % NUM_CLASSES].valid =
        (state_q[queue] == CAND_VALID) && fence_open;
    assign cand_o[SRC][(queue / NUM_CLASSES) % NUM_VCS][queue % NUM_CLASSES].entry =
        cand_q[queue];

    // Occupancy and candidate agree
    `GSW_ASSERT(occupancy_in_range,
                !(do_enq && !do_retire && (count_q[queue] == QCOUNT_W'(HDR_ENTRIES)))
                && !(do_retire && ((count_q[queue] == '0) || (issued_q[queue] == '0)))
                && !(do_rewind && (issued_q[queue] == '0))
                && (QCOUNT_W'(issued_q[queue]) <= count_q[queue])
                && (issued_q[queue] <= ISSUED_W'(MAX_INFLIGHT)))
    `GSW_ASSERT(candidate_matches_count,
                (count_q[queue] > QCOUNT_W'(issued_q[queue])) == (state_q[queue] != CAND_NONE))
    `GSW_ASSERT(issue_only_valid, !do_issue || ((state_q[queue] == CAND_VALID) && !do_rewind))
  end

  always_comb begin
    empty_o = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (count_q[queue] != '0) begin
        empty_o = 1'b0;
      end
    end
  end

  `GSW_ASSERT(fetch_grant_known, !fetch_q.valid || !$isunknown(fetch_gnt_i))

endmodule

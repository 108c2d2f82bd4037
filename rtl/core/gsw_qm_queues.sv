// ============================================================================
// gsw_qm_queues.sv : queue pointers, candidates and successors of one engine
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
    SLOT_EMPTY = 2'd0,
    SLOT_FETCH = 2'd1,
    SLOT_FULL  = 2'd2
  } slot_state_e;

  typedef logic [QUEUE_W-1:0] queue_idx_t;

  // Port 0's posted queue on VC0, held behind broadcast copies
  localparam int unsigned FENCE_VC    = 0;
  localparam int unsigned FENCE_QUEUE = (UPSTREAM_PORT * NUM_VCS + FENCE_VC) * NUM_CLASSES
                                        + int'(CLASS_P);

  // Same judgement as barrier_unmet, made of two compares with the ends of
  // the window of unsettled broadcasts instead of a subtraction and a compare
  function automatic logic fence_met(order_cnt_t barrier, order_cnt_t settled, order_cnt_t sent);
    logic above_settled;
    logic within_sent;
    above_settled = barrier > settled;
    within_sent   = barrier <= sent;
    if (settled <= sent) begin
      return !(above_settled && within_sent);
    end
    return !(above_settled || within_sent);
  endfunction

  function automatic queue_idx_t queue_of(port_id_t src, vc_id_t vc, tlp_class_e cls);
    return QUEUE_W'((int'(src) * NUM_VCS + int'(vc)) * NUM_CLASSES + int'(cls));
  endfunction

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  logic        [QCOUNT_W-1:0] count_q      [NUM_QUEUES];
  logic        [ISSUED_W-1:0] issued_q     [NUM_QUEUES];
  hdr_idx_t                   tail_q       [NUM_QUEUES];
  hdr_idx_t                   last_q       [NUM_QUEUES];
  qm_entry_t                  cand_q       [NUM_QUEUES];
  slot_state_e                cand_state_q [NUM_QUEUES];
  qm_entry_t                  succ_q       [NUM_QUEUES];
  slot_state_e                succ_state_q [NUM_QUEUES];
  logic                       follow_q     [NUM_QUEUES];
  logic                       more_q       [NUM_QUEUES];

  // --------------------------------------------------------------------------
  // Enqueue decode
  // --------------------------------------------------------------------------
  logic       [NUM_QUEUES-1:0] enq_hit;
  qm_entry_t  [NUM_PORTS-1:0]  enq_entry;
  queue_idx_t [NUM_PORTS-1:0]  enq_queue;
  logic       [NUM_PORTS-1:0]  enq_mine;

  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_enq
    assign enq_mine[src]  = enq_i[src].valid && (enq_i[src].desc.dest == DEST_W'(ENGINE));
    assign enq_queue[src] = queue_of(PORT_W'(src), enq_i[src].desc.egr_vc, enq_i[src].desc.cls);

    assign enq_entry[src].idx          = enq_i[src].idx;
    assign enq_entry[src].data_credits = enq_i[src].desc.data_credits;
    assign enq_entry[src].barrier      = enq_barrier_i[src];
    assign enq_entry[src].relaxed      = enq_i[src].desc.relaxed;
    assign enq_entry[src].id_ordered   = enq_i[src].desc.id_ordered;
    assign enq_entry[src].order_id     = enq_i[src].desc.order_id;

    // Link the new entry behind the current tail, also when the tail is in
    // flight, because a rewind walks back onto it. Fields stay zero when idle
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
  // Successor fetch
  // --------------------------------------------------------------------------
  // One request register per engine. An issue that leaves its successor to
  // be fetched writes it directly, and a slot that it could not serve is
  // picked up by a retry. An answer carries the entry whose link was read
  // and is taken only by a slot that waits for the entry after it.
  // The queue of the request, the retry and the answer is held one-hot, so
  // that neither the retry request nor the answer decodes an index.
  link_fetch_t           fetch_q;
  logic [NUM_QUEUES-1:0] fetch_hit_q;
  logic [NUM_QUEUES-1:0] rsp_hit_q;
  hdr_idx_t              rsp_addr_q;
  logic                  fetch_free;
  logic                  fetch_granted;

  logic [NUM_QUEUES-1:0] issue_fetch;
  hdr_idx_t [NUM_QUEUES-1:0] issue_addr_hit;
  hdr_idx_t              issue_addr;
  logic                  issue_needs_fetch;

  logic [NUM_QUEUES-1:0] retry_req;
  logic [NUM_QUEUES-1:0] retry_gnt;
  logic                  retry_valid;
  logic                  retry_take;
  link_fetch_t           retry_q;
  logic [NUM_QUEUES-1:0] retry_hit_q;
  port_id_t              retry_src;
  hdr_idx_t              retry_addr;
  hdr_idx_t              want_addr [NUM_QUEUES];

  assign fetch_granted = fetch_q.valid && fetch_gnt_i;
  assign fetch_free    = !fetch_q.valid || fetch_gnt_i;
  assign fetch_o       = fetch_q;

  assign issue_needs_fetch = |issue_fetch;

  always_comb begin
    issue_addr = '0;
    retry_src  = '0;
    retry_addr = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      issue_addr = issue_addr | issue_addr_hit[queue];
      if (retry_gnt[queue]) begin
        retry_src  = retry_src | QUEUE_SRC[queue];
        retry_addr = retry_addr | want_addr[queue];
      end
    end
  end

  // A retry is chosen a cycle before it is requested, so the round robin
  // and the address select end in a register. It is asked only for a queue
  // that no request or answer of its own covers.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      retry_req[queue] = ((cand_state_q[queue] == SLOT_FETCH)
                          || (succ_state_q[queue] == SLOT_FETCH))
                      && !fetch_hit_q[queue] && !retry_hit_q[queue] && !rsp_hit_q[queue];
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
    /* verilator lint_off PINCONNECTEMPTY */
    .gnt_idx_o  (),  // the one-hot grant selects
    /* verilator lint_on PINCONNECTEMPTY */
    .gnt_valid_o(retry_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q     <= '0;
      fetch_hit_q <= '0;
      retry_q     <= '0;
      retry_hit_q <= '0;
      rsp_hit_q   <= '0;
      rsp_addr_q  <= '0;
    end else begin
      rsp_hit_q <= fetch_granted ? fetch_hit_q : '0;
      if (fetch_granted) begin
        rsp_addr_q <= fetch_q.addr;
      end

      if (fetch_free) begin
        if (issue_needs_fetch) begin
          fetch_q.valid <= 1'b1;
          fetch_q.src   <= issue_i.src;
          fetch_q.addr  <= issue_addr;
          fetch_hit_q   <= issue_fetch;
        end else if (retry_q.valid) begin
          fetch_q     <= retry_q;
          fetch_hit_q <= retry_hit_q;
        end else begin
          fetch_q.valid <= 1'b0;
          fetch_hit_q   <= '0;
        end
      end

      if (retry_take) begin
        retry_q.valid <= 1'b1;
        retry_q.src   <= retry_src;
        retry_q.addr  <= retry_addr;
        retry_hit_q   <= retry_gnt;
      end else if (fetch_free && !issue_needs_fetch) begin
        retry_q.valid <= 1'b0;
        retry_hit_q   <= '0;
      end
    end
  end

  `GSW_ASSERT(fetch_hit_onehot, fetch_q.valid ? $onehot(fetch_hit_q) : (fetch_hit_q == '0))
  `GSW_ASSERT(retry_hit_onehot, retry_q.valid ? $onehot(retry_hit_q) : (retry_hit_q == '0))
  `GSW_ASSERT(answer_hit_onehot, $onehot0(rsp_hit_q))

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
    logic do_answer;

    // Events are decoded from their fields, so no index adder sits behind
    // the scheduler's issue register
    function automatic logic names_queue(port_id_t src, vc_id_t vc, tlp_class_e cls);
      return (src == PORT_W'(SRC)) && (vc == VC_W'(VC)) && (cls == tlp_class_e'(CLS));
    endfunction

    assign do_enq    = enq_hit[queue];
    assign do_issue  = issue_i.valid && names_queue(issue_i.src, issue_i.vc, issue_i.cls);
    assign do_retire = retire_i.valid && names_queue(retire_i.src, retire_i.vc, retire_i.cls);
    assign do_rewind = rewind_i.valid && names_queue(rewind_i.src, rewind_i.vc, rewind_i.cls);
    assign do_answer = rsp_hit_q[queue];

    assign issue_fetch[queue]    = do_issue && (succ_state_q[queue] == SLOT_FULL) && more_q[queue];
    assign issue_addr_hit[queue] = issue_fetch[queue] ? succ_q[queue].idx : '0;
    assign want_addr[queue]      = (cand_state_q[queue] == SLOT_FETCH) ? last_q[queue]
                                                                       : cand_q[queue].idx;

    // ------------------------------------------------------------------------
    // Slots after the rewind or issue of this cycle
    // ------------------------------------------------------------------------
    // Unissued entries after the event, before this cycle's enqueue: none,
    // exactly one, or two and more
    qm_entry_t   cand_mid;
    slot_state_e cand_state_mid;
    qm_entry_t   succ_mid;
    slot_state_e succ_state_mid;
    hdr_idx_t    last_d;
    logic        none_mid;
    logic        one_mid;
    logic        two_mid;

    // The answer address is compared with every entry that can end up before
    // a waiting slot, and the event only selects a result
    logic        answer_after_last;
    logic        answer_after_cand;
    logic        rsp_is_last;
    logic        rsp_is_cand;
    logic        rsp_is_succ;
    logic        rsp_is_rewound;

    assign rsp_is_last    = last_q[queue] == rsp_addr_q;
    assign rsp_is_cand    = cand_q[queue].idx == rsp_addr_q;
    assign rsp_is_succ    = succ_q[queue].idx == rsp_addr_q;
    assign rsp_is_rewound = rewind_i.entry.idx == rsp_addr_q;

    always_comb begin
      cand_mid       = cand_q[queue];
      cand_state_mid = cand_state_q[queue];
      succ_mid       = succ_q[queue];
      succ_state_mid = succ_state_q[queue];
      last_d         = last_q[queue];
      none_mid       = cand_state_q[queue] == SLOT_EMPTY;
      one_mid        = (cand_state_q[queue] != SLOT_EMPTY) && !follow_q[queue];
      two_mid        = follow_q[queue];
      answer_after_last = rsp_is_last;
      answer_after_cand = rsp_is_cand;
      // The walk runs newest first, so the rewound entry is the one just
      // before the candidate, which moves down to the successor
      if (do_rewind) begin
        cand_mid       = rewind_i.entry;
        cand_state_mid = SLOT_FULL;
        succ_mid       = cand_q[queue];
        succ_state_mid = cand_state_q[queue];
        none_mid       = 1'b0;
        one_mid        = cand_state_q[queue] == SLOT_EMPTY;
        two_mid        = cand_state_q[queue] != SLOT_EMPTY;
        answer_after_cand = rsp_is_rewound;
      end else if (do_issue) begin
        last_d         = cand_q[queue].idx;
        cand_mid       = succ_q[queue];
        cand_state_mid = succ_state_q[queue];
        succ_state_mid = issue_fetch[queue] ? SLOT_FETCH : SLOT_EMPTY;
        none_mid       = !follow_q[queue];
        one_mid        = follow_q[queue] && !more_q[queue];
        two_mid        = more_q[queue];
        answer_after_last = rsp_is_cand;
        answer_after_cand = rsp_is_succ;
      end
    end

    // ------------------------------------------------------------------------
    // Answer, enqueue bypass and barrier refresh
    // ------------------------------------------------------------------------
    logic        take_cand;
    logic        take_succ;
    logic        refresh;
    qm_entry_t   cand_d;
    slot_state_e cand_state_d;
    qm_entry_t   succ_d;
    slot_state_e succ_state_d;

    assign take_cand = do_answer && (cand_state_mid == SLOT_FETCH) && answer_after_last;
    assign take_succ = do_answer && (succ_state_mid == SLOT_FETCH) && answer_after_cand;

    // A waiting candidate whose barrier is met takes the retired count as its
    // barrier, so that it stays met however many posted requests pass it
    assign refresh = (CLS != int'(CLASS_P)) && (cand_state_q[queue] == SLOT_FULL)
                  && !do_rewind && !do_issue
                  && !barrier_unmet(cand_q[queue].barrier, ret_cnt_i[SRC][VC],
                                    enq_cnt_i[SRC][VC]);

    always_comb begin
      cand_d       = cand_mid;
      cand_state_d = cand_state_mid;
      succ_d       = succ_mid;
      succ_state_d = succ_state_mid;

      // The successor is fetched once the candidate is filled
      if (take_cand) begin
        cand_d       = fetch_data_i;
        cand_state_d = SLOT_FULL;
        if ((succ_state_mid == SLOT_EMPTY) && two_mid) begin
          succ_state_d = SLOT_FETCH;
        end
      end
      if (take_succ) begin
        succ_d       = fetch_data_i;
        succ_state_d = SLOT_FULL;
      end

      if (do_enq && none_mid) begin
        cand_d       = enq_entry[SRC];
        cand_state_d = SLOT_FULL;
      end else if (do_enq && one_mid) begin
        succ_d       = enq_entry[SRC];
        succ_state_d = SLOT_FULL;
      end

      if (refresh) begin
        cand_d.barrier = ret_cnt_i[SRC][VC];
      end
    end

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    logic [QCOUNT_W-1:0] count_d;
    logic [ISSUED_W-1:0] issued_d;
    logic [QCOUNT_W-1:0] unissued;
    logic [1:0]          unissued_up;
    logic                follow_d;
    logic                more_d;

    // Both neighbours of the count are formed from the register alone, so the
    // retire decode only picks one
    always_comb begin
      count_d = count_q[queue];
      if (do_enq && !do_retire) begin
        count_d = count_q[queue] + 1'b1;
      end else if (!do_enq && do_retire) begin
        count_d = count_q[queue] - 1'b1;
      end
    end

    assign issued_d = issued_q[queue] + ISSUED_W'(do_issue) - ISSUED_W'(do_retire)
                    - ISSUED_W'(do_rewind);

    // A retire takes one from both counts and leaves the unissued entries, so
    // the flags follow from the registered count and the other events
    assign unissued    = count_q[queue] - QCOUNT_W'(issued_q[queue]);
    assign unissued_up = 2'(do_enq) + 2'(do_rewind);

    always_comb begin
      if (do_issue) begin
        unique case (unissued_up)
          2'd0:    {follow_d, more_d} = {unissued > QCOUNT_W'(2), unissued > QCOUNT_W'(3)};
          2'd1:    {follow_d, more_d} = {unissued > QCOUNT_W'(1), unissued > QCOUNT_W'(2)};
          default: {follow_d, more_d} = {unissued > QCOUNT_W'(0), unissued > QCOUNT_W'(1)};
        endcase
      end else begin
        unique case (unissued_up)
          2'd0:    {follow_d, more_d} = {unissued > QCOUNT_W'(1), unissued > QCOUNT_W'(2)};
          2'd1:    {follow_d, more_d} = {unissued > QCOUNT_W'(0), unissued > QCOUNT_W'(1)};
          default: {follow_d, more_d} = {1'b1, unissued > QCOUNT_W'(0)};
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[queue]      <= '0;
        issued_q[queue]     <= '0;
        tail_q[queue]       <= '0;
        last_q[queue]       <= '0;
        cand_q[queue]       <= '0;
        cand_state_q[queue] <= SLOT_EMPTY;
        succ_q[queue]       <= '0;
        succ_state_q[queue] <= SLOT_EMPTY;
        follow_q[queue]     <= 1'b0;
        more_q[queue]       <= 1'b0;
      end else begin
        count_q[queue]      <= count_d;
        issued_q[queue]     <= issued_d;
        follow_q[queue]     <= follow_d;
        more_q[queue]       <= more_d;
        if (do_enq) begin
          tail_q[queue] <= enq_entry[SRC].idx;
        end
        last_q[queue]       <= last_d;
        cand_q[queue]       <= cand_d;
        cand_state_q[queue] <= cand_state_d;
        succ_q[queue]       <= succ_d;
        succ_state_q[queue] <= succ_state_d;
      end
    end

    // ------------------------------------------------------------------------
    // Broadcast fence
    // ------------------------------------------------------------------------
    logic fence_open;

    if ((ENGINE != UPSTREAM_PORT) && (ENGINE < NUM_PORTS) && (queue == FENCE_QUEUE))
    begin : g_fence
      logic fence_open_q;
      logic fence_open_d;
      logic met_cand;
      logic met_succ;
      logic met_rewound;
      logic met_answer;
      logic met_enq;
      logic met_mid;

      // The settled count is taken a cycle early, which can only hold the
      // fence a cycle longer, because it never decreases. The tag is judged
      // like a barrier so that the compare survives the 12-bit wrap.
      // Every entry that can become the candidate is judged at once, and the
      // events of the cycle select the result, so the link store answer
      // passes two compares and a mux.
      assign met_cand    = fence_met(cand_q[queue].barrier, fence_cnt_i, bcast_cnt_i);
      assign met_succ    = fence_met(succ_q[queue].barrier, fence_cnt_i, bcast_cnt_i);
      assign met_rewound = fence_met(rewind_i.entry.barrier, fence_cnt_i, bcast_cnt_i);
      assign met_answer  = fence_met(fetch_data_i.barrier, fence_cnt_i, bcast_cnt_i);
      assign met_enq     = fence_met(enq_entry[SRC].barrier, fence_cnt_i, bcast_cnt_i);

      always_comb begin
        met_mid = met_cand;
        if (do_rewind) begin
          met_mid = met_rewound;
        end else if (do_issue) begin
          met_mid = met_succ;
        end

        fence_open_d = met_mid;
        if (do_enq && none_mid) begin
          fence_open_d = met_enq;
        end else if (take_cand) begin
          fence_open_d = met_answer;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fence_open_q <= 1'b0;
        end else begin
          fence_open_q <= fence_open_d;
        end
      end

      `GSW_ASSERT(fence_judges_candidate,
                  fence_open_d == !barrier_unmet(cand_d.barrier, fence_cnt_i, bcast_cnt_i))

      assign fence_open = fence_open_q;

      `GSW_ASSERT(fence_open_at_issue, !do_issue || fence_open_q)
      `GSW_ASSERT(fence_stays_open,
                  fence_open_q && (cand_state_q[queue] == SLOT_FULL) && !do_issue && !do_rewind
                  |=> fence_open_q)
      `GSW_COVER(fence_holds, (cand_state_q[queue] == SLOT_FULL) && !fence_open_q)
    end else begin : g_no_fence
      assign fence_open = 1'b1;
    end

    assign cand_o[SRC][VC][CLS].valid = (cand_state_q[queue] == SLOT_FULL) && fence_open;
    assign cand_o[SRC][VC][CLS].entry = cand_q[queue];

    // ------------------------------------------------------------------------
    // Assertions on the queue state
    // ------------------------------------------------------------------------
    `GSW_ASSERT(occupancy_in_range,
                !(do_enq && !do_retire && (count_q[queue] == QCOUNT_W'(HDR_ENTRIES)))
                && !(do_retire && ((count_q[queue] == '0) || (issued_q[queue] == '0)))
                && !(do_rewind && (issued_q[queue] <= ISSUED_W'(do_retire)))
                && (QCOUNT_W'(issued_q[queue]) <= count_q[queue])
                && (issued_q[queue] <= ISSUED_W'(MAX_INFLIGHT)))
    `GSW_ASSERT(unissued_flags,
                (follow_q[queue] == (unissued > QCOUNT_W'(1)))
                && (more_q[queue] == (unissued > QCOUNT_W'(2))))
    `GSW_ASSERT(candidate_matches_count,
                (unissued != '0) == (cand_state_q[queue] != SLOT_EMPTY))
    `GSW_ASSERT(successor_matches_count,
                ((succ_state_q[queue] == SLOT_EMPTY) || follow_q[queue])
                && !((cand_state_q[queue] == SLOT_FULL) && follow_q[queue]
                     && (succ_state_q[queue] == SLOT_EMPTY)))
    `GSW_ASSERT(one_answer_awaited,
                (succ_state_q[queue] != SLOT_FETCH) || (cand_state_q[queue] == SLOT_FULL))
    `GSW_ASSERT(issue_only_full,
                !do_issue || ((cand_state_q[queue] == SLOT_FULL) && !do_rewind))
    `GSW_ASSERT(enqueue_into_empty_slot,
                !(do_enq && none_mid && (cand_state_mid != SLOT_EMPTY))
                && !(do_enq && one_mid && ((succ_state_mid != SLOT_EMPTY) || take_succ)))
    `GSW_ASSERT(answer_fills_one_slot, !(take_cand && take_succ))

    `GSW_COVER(answer_at_issue, take_cand && do_issue)
    `GSW_COVER(answer_at_rewind, take_succ && do_rewind)
    `GSW_COVER(enqueue_at_issue, do_enq && do_issue && one_mid)
    `GSW_COVER(rewind_of_waiting, do_rewind && (cand_state_q[queue] == SLOT_FETCH))

`ifndef SYNTHESIS
    // Shadow of the queue in order, from the enqueues and retires alone. The
    // candidate, the successor, the last issued entry, each rewind and each
    // answer taken must be the entries at their positions in it.
    // A refreshed barrier moves down with its candidate on a rewind, so the
    // barrier is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic same_entry(qm_entry_t held, qm_entry_t queued);
      return (held.idx == queued.idx) && (held.data_credits == queued.data_credits)
          && (held.relaxed == queued.relaxed) && (held.id_ordered == queued.id_ordered)
          && (held.order_id == queued.order_id);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    qm_entry_t shadow_q [HDR_ENTRIES];
    hdr_idx_t  shadow_head_q;
    hdr_idx_t  at_cand;
    hdr_idx_t  at_cand_mid;

    assign at_cand     = shadow_head_q + HDR_IDX_W'(issued_q[queue]);
    assign at_cand_mid = at_cand + HDR_IDX_W'(do_issue) - HDR_IDX_W'(do_rewind);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_head_q <= '0;
      end else begin
        if (do_enq) begin
          shadow_q[shadow_head_q + HDR_IDX_W'(count_q[queue])] <= enq_entry[SRC];
        end
        if (do_retire) begin
          shadow_head_q <= shadow_head_q + 1'b1;
        end
      end
    end

    `GSW_ASSERT(candidate_in_order,
                (cand_state_q[queue] != SLOT_FULL) || same_entry(cand_q[queue], shadow_q[at_cand]))
    `GSW_ASSERT(successor_follows_link,
                (succ_state_q[queue] != SLOT_FULL)
                || same_entry(succ_q[queue], shadow_q[at_cand + 1'b1]))
    `GSW_ASSERT(fetch_after_last_issued,
                (cand_state_q[queue] != SLOT_FETCH)
                || ((issued_q[queue] != '0) && (last_q[queue] == shadow_q[at_cand - 1'b1].idx)))
    `GSW_ASSERT(rewind_newest_issued,
                !do_rewind || (rewind_i.entry.idx == shadow_q[at_cand - 1'b1].idx))
    `GSW_ASSERT(answer_matches_named_entry,
                !(take_cand && (fetch_data_i != shadow_q[at_cand_mid]))
                && !(take_succ && (fetch_data_i != shadow_q[at_cand_mid + 1'b1])))
`endif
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

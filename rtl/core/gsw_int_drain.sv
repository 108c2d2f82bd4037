// ============================================================================
// gsw_int_drain.sv : drain of the queues bound for the internal function
// ============================================================================

`include "gsw_assert.svh"

module gsw_int_drain
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,

  // Queues bound for the internal function
  input  qm_cand_array_t                                          cand_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0]                 ret_cnt_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0]                 enq_cnt_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                 id_uniform_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][15:0]           id_value_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Port 0's enqueues and posted counts on VC0, for broadcasts only
  input  order_cnt_t [NUM_PORTS-1:0]                              up_posted_cnt_i,
  input  order_cnt_t [NUM_PORTS-1:0]                              up_retired_cnt_i,
  input  enq_t                                                    up_enq_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output qm_sel_t                                                 issue_o,
  output qm_sel_t                                                 retire_o,
  output posted_ret_t                                             posted_ret_o,

  // Requests moved here by a flush
  input  handoff_t   [NUM_PORTS-1:0]                              handoff_i,
  output logic       [NUM_PORTS-1:0]                              handoff_ready_o,

  // Buffer
  output hdr_rd_req_t                                             hdr_rd_o,
  input  logic                                                    hdr_rd_gnt_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  hdr_rd_rsp_t                                             hdr_rd_i,  // no cells read
  /* verilator lint_on UNUSEDSIGNAL */
  output fin_query_t                                              fin_query_o,
  input  fin_state_t                                              fin_state_i,
  output discard_req_t                                            discard_o,
  input  logic                                                    discard_ready_i,

  // Internal function
  output int_rx_t                                                 int_rx_o,
  input  logic                                                    int_rx_ready_i,

  // Broadcast copies in the internal TLP source, and the fence they open
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the copy fields and the link state are needed
  input  int_tx_t      [NUM_PORTS-1:0]                            int_tx_i,
  input  port_status_t [NUM_PORTS-1:0]                            port_status_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [NUM_PORTS-1:0]                            int_tx_pop_i,
  output order_cnt_t   [NUM_PORTS-1:0]                            fence_cnt_o,
  output logic         [NUM_PORTS-1:0]                            settle_o
);

  typedef logic [NUM_SLOTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] queue_mask_t;
  typedef logic [NUM_PORTS-1:0][ORDER_CNT_W-1:0]               bcast_counts_t;

  localparam logic [NUM_PORTS-1:0] DS_MASK = ~(NUM_PORTS'(1) << UPSTREAM_PORT);

  typedef enum logic [2:0] {
    DR_IDLE    = 3'd0,
    DR_HDR     = 3'd1,
    DR_HDR_RSP = 3'd2,
    DR_FIN     = 3'd3,
    DR_PRESENT = 3'd4,
    DR_DISCARD = 3'd5
  } drain_state_e;

  drain_state_e st_q;

  // --------------------------------------------------------------------------
  // Own queues: ordering barrier only
  // --------------------------------------------------------------------------
  queue_mask_t elig_q;
  queue_mask_t elig_next;
  logic        issuing;
  qm_sel_t     pick;
  qm_sel_t     issue_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          elig_next[slot][vc][cls] = cand_i[slot][vc][cls].valid
                                  && order_met(cand_i[slot][vc][cls].entry, tlp_class_e'(cls),
                                               ret_cnt_i[slot][vc], enq_cnt_i[slot][vc],
                                               id_uniform_i[slot][vc], id_value_i[slot][vc]);
        end
      end
    end
    if (issuing) begin
      elig_next[pick.src][pick.vc][pick.cls] = 1'b0;
    end
    if (issue_q.valid) begin
      elig_next[issue_q.src][issue_q.vc][issue_q.cls] = 1'b0;
    end
  end

  // The issue reaches the queue manager a cycle after the pick, and the
  // queue stays out of the arbitration until its candidate has moved on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q  <= '0;
      issue_q <= '0;
    end else begin
      elig_q  <= elig_next;
      issue_q <= pick;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] queue_gnt;  // index output is used instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_W-1:0]    queue_idx;
  logic                  queue_valid;
  logic [NUM_PORTS-1:0]  handoff_req;
  logic [NUM_PORTS-1:0]  handoff_gnt;
  port_id_t              handoff_idx;
  logic                  handoff_valid;
  logic                  turn_q;
  logic                  take_queue;
  logic                  take_handoff;

  gsw_rr_arb #(
    .N(NUM_QUEUES)
  ) u_queue_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (elig_q),
    .advance_i  (take_queue),
    .gnt_o      (queue_gnt),
    .gnt_idx_o  (queue_idx),
    .gnt_valid_o(queue_valid)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_handoff
    assign handoff_req[port] = handoff_i[port].valid;
  end

  gsw_rr_arb #(
    .N(NUM_PORTS)
  ) u_handoff_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (handoff_req),
    .advance_i  (take_handoff),
    .gnt_o      (handoff_gnt),
    .gnt_idx_o  (handoff_idx),
    .gnt_valid_o(handoff_valid)
  );

  // Own queues and hand-offs take turns
  assign take_queue   = (st_q == DR_IDLE) && queue_valid && (!handoff_valid || turn_q);
  assign take_handoff = (st_q == DR_IDLE) && handoff_valid && !take_queue;

  always_comb begin
    pick.valid = take_queue;
    pick.src   = QUEUE_SRC[queue_idx];
    pick.vc    = QUEUE_VC[queue_idx];
    pick.cls   = tlp_class_e'(QUEUE_CLS[queue_idx]);
  end

  assign issuing         = take_queue;
  assign issue_o         = issue_q;
  assign handoff_ready_o = take_handoff ? handoff_gnt : '0;

  // --------------------------------------------------------------------------
  // One TLP at a time
  // --------------------------------------------------------------------------
  logic        own_q;
  port_id_t    src_q;
  vc_id_t      vc_q;
  tlp_class_e  cls_q;
  hdr_idx_t    idx_q;
  int_reason_e reason_q;
  tlp_desc_t   desc_q;
  bcast_counts_t barrier_q;
  bcast_counts_t bcast_counts;
  logic        is_bcast;
  logic        settle_full;
  logic [BUF_RD_LATENCY-1:0] hdr_pipe_q;
  fin_query_t  query;
  fin_query_t  query_q;
  logic        fin_known;

  always_comb begin
    query       = '0;
    query.valid = (st_q == DR_FIN);
    query.src   = src_q;
    query.idx   = idx_q;
  end

  assign fin_query_o = query;
  assign fin_known   = query.valid && (query_q == query) && fin_state_i.done;

  always_comb begin
    hdr_rd_o       = '0;
    hdr_rd_o.valid = st_q == DR_HDR;
    hdr_rd_o.src   = src_q;
    hdr_rd_o.idx   = idx_q;

    discard_o       = '0;
    discard_o.valid = st_q == DR_DISCARD;
    discard_o.src   = src_q;
    discard_o.idx   = idx_q;

    int_rx_o               = '0;
    int_rx_o.valid         = st_q == DR_PRESENT;
    int_rx_o.desc          = desc_q;
    int_rx_o.src           = src_q;
    int_rx_o.reason        = reason_q;
    int_rx_o.bcast_barrier = barrier_q;

    retire_o       = '0;
    retire_o.valid = (st_q == DR_DISCARD) && discard_ready_i && own_q;
    retire_o.src   = src_q;
    retire_o.vc    = vc_q;
    retire_o.cls   = cls_q;

    posted_ret_o       = '0;
    posted_ret_o.valid = retire_o.valid && (cls_q == CLASS_P);
    posted_ret_o.src   = src_q;
    posted_ret_o.vc    = vc_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  qm_entry_t pick_entry;  // only the index is needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_entry = cand_i[pick.src][pick.vc][pick.cls].entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q       <= DR_IDLE;
      own_q      <= 1'b0;
      src_q      <= '0;
      vc_q       <= '0;
      cls_q      <= CLASS_P;
      idx_q      <= '0;
      reason_q   <= INT_REQUEST;
      desc_q     <= '0;
      barrier_q  <= '0;
      hdr_pipe_q <= '0;
      query_q    <= '0;
      turn_q     <= 1'b0;
    end else begin
      query_q    <= query;
      hdr_pipe_q <= {hdr_pipe_q[BUF_RD_LATENCY-2:0], (st_q == DR_HDR) && hdr_rd_gnt_i};

      unique case (st_q)
        DR_IDLE: begin
          if (take_queue) begin
            st_q     <= DR_HDR;
            own_q    <= 1'b1;
            src_q    <= pick.src;
            vc_q     <= pick.vc;
            cls_q    <= pick.cls;
            idx_q    <= pick_entry.idx;
            reason_q <= INT_REQUEST;
            turn_q   <= 1'b0;
          end else if (take_handoff) begin
            st_q     <= DR_HDR;
            own_q    <= 1'b0;
            src_q    <= handoff_i[handoff_idx].src;
            vc_q     <= '0;
            cls_q    <= CLASS_NP;
            idx_q    <= handoff_i[handoff_idx].idx;
            reason_q <= handoff_i[handoff_idx].reason;
            turn_q   <= 1'b1;
          end
        end
        DR_HDR: begin
          if (hdr_rd_gnt_i) begin
            st_q <= DR_HDR_RSP;
          end
        end
        DR_HDR_RSP: begin
          if (hdr_pipe_q[BUF_RD_LATENCY-1]) begin
            st_q   <= DR_FIN;
            desc_q <= hdr_rd_i.desc;
          end
        end
        DR_FIN: begin
          if (fin_known && !(is_bcast && settle_full)) begin
            st_q      <= fin_state_i.bad ? DR_DISCARD : DR_PRESENT;
            barrier_q <= is_bcast ? bcast_counts : '0;
          end
        end
        DR_PRESENT: begin
          if (int_rx_ready_i) begin
            st_q <= DR_DISCARD;
          end
        end
        DR_DISCARD: begin
          if (discard_ready_i) begin
            st_q <= DR_IDLE;
          end
        end
        default: begin
          st_q <= DR_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Broadcast counts
  // --------------------------------------------------------------------------
  // Port 0's posted counts towards each port are stored beside the partition
  // when a broadcast is enqueued, so its copies wait for exactly the writes
  // queued before it. The read repeats while the end status is awaited,
  // because the RAM output is not held.
  localparam int unsigned COUNTS_W = NUM_PORTS * ORDER_CNT_W;

  logic          bcast_store;
  bcast_counts_t store_counts;

  assign bcast_store = up_enq_i.valid && (up_enq_i.desc.dest == DEST_W'(INTERNAL_DEST))
                    && copied_broadcast(up_enq_i.desc);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      store_counts[port] = DS_MASK[port] ? up_posted_cnt_i[port] : '0;
    end
  end

  gsw_ram_1r1w #(
    .DEPTH(HDR_ENTRIES),
    .WIDTH(COUNTS_W)
  ) u_counts (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (bcast_store),
    .wr_addr_i(up_enq_i.idx),
    .wr_data_i(store_counts),
    .rd_en_i  ((st_q == DR_HDR_RSP) || (st_q == DR_FIN)),
    .rd_addr_i(idx_q),
    .rd_data_o(bcast_counts)
  );

  assign is_bcast = own_q && (src_q == port_id_t'(UPSTREAM_PORT)) && copied_broadcast(desc_q);

  // --------------------------------------------------------------------------
  // Broadcast settling
  // --------------------------------------------------------------------------
  // A broadcast that leaves the drain takes an entry here until it is settled
  // on every port: discarded, or its copy skipped, sent or flushed. Entries
  // settle out of order across ports, so each port walks them with its own
  // pointer and counts the broadcasts settled for it. That count opens port
  // 0's posted queue to the port (gsw_qm_queues). The drain holds a further
  // broadcast while every entry is in use.
  localparam int unsigned SETTLE_DEPTH = BCAST_SETTLE_DEPTH;
  localparam int unsigned SETTLE_IDX_W = $clog2(SETTLE_DEPTH);
  localparam int unsigned SETTLE_PTR_W = SETTLE_IDX_W + 1;

  typedef logic [SETTLE_PTR_W-1:0] settle_ptr_t;
  typedef logic [SETTLE_IDX_W-1:0] settle_idx_t;

  logic        [SETTLE_DEPTH-1:0]                handed_q;
  logic        [SETTLE_DEPTH-1:0][NUM_PORTS-1:0] wait_q;
  bcast_counts_t [SETTLE_DEPTH-1:0]              copy_barrier_q;
  settle_ptr_t                                   head_q;
  settle_ptr_t                                   tail_q;
  settle_ptr_t [NUM_PORTS-1:0]                   walk_q;
  order_cnt_t  [NUM_PORTS-1:0]                   settled_q;
  logic        [NUM_PORTS-1:0]                   down_q;
  logic                                          settle_alloc;

  assign settle_full  = (tail_q - head_q) == SETTLE_PTR_W'(SETTLE_DEPTH);
  assign settle_alloc = (st_q == DR_FIN) && fin_known && is_bcast && !settle_full;

  // Same view of the link state as the internal TLP source, which discards
  // queued copies and skips ports outside DL_Active
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        down_q[port] <= port_status_i[port].dl_state != DL_ACTIVE;
      end
    end
  end

  // Oldest entry still waiting for its copies to be queued, and per port the
  // oldest entry whose copy is queued
  logic                          copy_settle;
  logic        [NUM_PORTS-1:0]   copy_pop;
  logic                          push_hit;
  settle_idx_t                   push_idx;
  logic        [NUM_PORTS-1:0]   pop_hit;
  settle_idx_t [NUM_PORTS-1:0]   pop_idx;

  assign copy_settle = int_tx_i[UPSTREAM_PORT].copy_settle;

  always_comb begin
    push_hit = 1'b0;
    push_idx = '0;
    pop_hit  = '0;
    pop_idx  = '0;
    for (int offset = SETTLE_DEPTH - 1; offset >= 0; offset--) begin
      settle_idx_t entry;
      entry = head_q[SETTLE_IDX_W-1:0] + SETTLE_IDX_W'(offset);
      if (handed_q[entry]) begin
        push_hit = 1'b1;
        push_idx = entry;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!handed_q[entry] && wait_q[entry][port]) begin
          pop_hit[port] = 1'b1;
          pop_idx[port] = entry;
        end
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      copy_pop[port] = int_tx_pop_i[port] && int_tx_i[port].valid
                    && int_tx_i[port].barrier_valid;
    end
  end

  // Entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q       <= '0;
      wait_q         <= '0;
      copy_barrier_q <= '0;
    end else begin
      for (int entry = 0; entry < SETTLE_DEPTH; entry++) begin
        if (settle_alloc && (tail_q[SETTLE_IDX_W-1:0] == SETTLE_IDX_W'(entry))) begin
          handed_q[entry]       <= !fin_state_i.bad;
          wait_q[entry]         <= fin_state_i.bad ? '0 : DS_MASK;
          copy_barrier_q[entry] <= bcast_counts;
        end else if (copy_settle && push_hit && (push_idx == SETTLE_IDX_W'(entry))) begin
          handed_q[entry] <= 1'b0;
          for (int port = 0; port < NUM_PORTS; port++) begin
            wait_q[entry][port] <= DS_MASK[port] && int_tx_i[port].copy_queued;
          end
        end else begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            if ((copy_pop[port] && (pop_idx[port] == SETTLE_IDX_W'(entry)))
                || (down_q[port] && !handed_q[entry])) begin
              wait_q[entry][port] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Walk per port and retirement of entries settled everywhere. Each copy
  // counts as a posted request of port 0 to its port, so an entry settles
  // for a port only once the posted requests queued before the broadcast
  // have retired there. A discarded or skipped copy would otherwise be
  // counted before them and let a later read pass one of them.
  logic [NUM_PORTS-1:0] walk_step;
  logic                 head_pass;

  always_comb begin
    head_pass = head_q != tail_q;
    for (int port = 0; port < NUM_PORTS; port++) begin
      settle_idx_t entry;
      entry           = walk_q[port][SETTLE_IDX_W-1:0];
      walk_step[port] = DS_MASK[port] && (walk_q[port] != tail_q)
                     && !handed_q[entry] && !wait_q[entry][port]
                     && !barrier_unmet(copy_barrier_q[entry][port], up_retired_cnt_i[port],
                                       up_posted_cnt_i[port]);
      if (DS_MASK[port] && (walk_q[port] == head_q)) begin
        head_pass = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      walk_q    <= '0;
      settled_q <= '0;
    end else begin
      if (settle_alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_pass) begin
        head_q <= head_q + 1'b1;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (walk_step[port]) begin
          walk_q[port]    <= walk_q[port] + 1'b1;
          settled_q[port] <= settled_q[port] + 1'b1;
        end
      end
    end
  end

  assign fence_cnt_o = settled_q;
  assign settle_o    = walk_step;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_settle_check
    if (port != UPSTREAM_PORT) begin : g_down
      `GSW_ASSERT(copy_pop_expected, !copy_pop[port] || pop_hit[port])
      `GSW_ASSERT(copy_only_when_up, !(copy_settle && int_tx_i[port].copy_queued && down_q[port]))
      `GSW_ASSERT(walk_in_range, (walk_q[port] - head_q) <= (tail_q - head_q))
      `GSW_COVER(copy_flushed, down_q[port] && pop_hit[port])
    end
  end

  `GSW_ASSERT(settle_expected, !copy_settle || push_hit)
  `GSW_ASSERT(settle_no_upstream_copy, !pop_hit[UPSTREAM_PORT])
  `GSW_ASSERT(settle_in_range, (tail_q - head_q) <= SETTLE_PTR_W'(SETTLE_DEPTH))
  `GSW_ASSERT(settle_free_entry_idle, !settle_alloc
              || (!handed_q[tail_q[SETTLE_IDX_W-1:0]] && (wait_q[tail_q[SETTLE_IDX_W-1:0]] == '0)))
  `GSW_COVER(settle_full_hold, (st_q == DR_FIN) && fin_known && is_bcast && settle_full)

  `GSW_ASSERT(issue_from_candidate, !issuing || cand_i[pick.src][pick.vc][pick.cls].valid)
  `GSW_ASSERT(int_rx_held,
              int_rx_o.valid && !int_rx_ready_i |=> int_rx_o.valid && $stable(int_rx_o))
  `GSW_ASSERT(hdr_rsp_on_time, !hdr_pipe_q[BUF_RD_LATENCY-1] || hdr_rd_i.valid)
  `GSW_COVER(handoff_taken, take_handoff)

endmodule

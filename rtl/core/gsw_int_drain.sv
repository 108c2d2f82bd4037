// ============================================================================
// gsw_int_drain.sv : drain of the queues bound for the internal function
// ============================================================================

`include "gsw_assert.svh"

module gsw_int_drain
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,

  // Queues bound for the internal function
  input  qm_cand_array_t                                          cand_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0]                 ret_cnt_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                 id_uniform_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][15:0]           id_value_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]  enq_cnt_i,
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
  input  logic                                                    int_rx_ready_i
);

  typedef logic [NUM_SLOTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] queue_mask_t;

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
          order_cnt_t gap;
          logic       order_ok;
          gap      = ret_cnt_i[slot][vc] - cand_i[slot][vc][cls].entry.barrier;
          order_ok = (cls == int'(CLASS_P))
                  || ((cls == int'(CLASS_CPL)) && cand_i[slot][vc][cls].entry.relaxed)
                  || !gap[ORDER_CNT_W-1]
                  || (cand_i[slot][vc][cls].entry.id_ordered && id_uniform_i[slot][vc]
                      && (id_value_i[slot][vc] != cand_i[slot][vc][cls].entry.order_id));
          elig_next[slot][vc][cls] = cand_i[slot][vc][cls].valid && order_ok;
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
  logic [NUM_PORTS-1:0][ORDER_CNT_W-1:0] barrier_q;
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
          if (fin_known) begin
            st_q <= fin_state_i.bad ? DR_DISCARD : DR_PRESENT;
            for (int port = 0; port < NUM_PORTS; port++) begin
              barrier_q[port] <= own_q ? enq_cnt_i[src_q][port][desc_q.egr_vc] : '0;
            end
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

  `GSW_ASSERT(issue_from_candidate, !issuing || cand_i[pick.src][pick.vc][pick.cls].valid)
  `GSW_ASSERT(int_rx_held,
              int_rx_o.valid && !int_rx_ready_i |=> int_rx_o.valid && $stable(int_rx_o))
  `GSW_ASSERT(hdr_rsp_on_time, !hdr_pipe_q[BUF_RD_LATENCY-1] || hdr_rd_i.valid)
  `GSW_COVER(handoff_taken, take_handoff)

endmodule

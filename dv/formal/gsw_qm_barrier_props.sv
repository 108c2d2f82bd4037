// ============================================================================
// gsw_qm_barrier_props.sv : ordering barriers of queue candidates
// ============================================================================

`include "gsw_fv.svh"

module gsw_qm_barrier_props
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
#(
  parameter int unsigned TRACK_SRC  = 0,
  parameter int unsigned TRACK_DEST = 0,
  parameter int unsigned TRACK_VC   = 0
) (
  input logic                                                      clk_i,
  input logic                                                      rst_ni,
  input enq_t           [NUM_PORTS-1:0]                            enq_i,
  input posted_ret_t    [NUM_ENGINES-1:0]                          posted_ret_i,
  input logic           [NUM_PORTS-1:0]                            settle_i,
  input qm_cand_array_t [NUM_ENGINES-1:0]                          cand_o,
  input qm_sel_t        [NUM_ENGINES-1:0]                          issue_i,
  input qm_rewind_t     [NUM_ENGINES-1:0]                          rewind_i,
  input order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] enq_cnt_o,
  input order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] ret_cnt_o
);

  // A barrier is unmet while it lies 1 to E - R ahead of the retired count R,
  // with E the enqueue count of the same source, destination and VC
  function automatic logic unmet(input order_cnt_t barrier, input order_cnt_t retired,
                                 input order_cnt_t enqueued);
    order_cnt_t ahead;
    ahead = barrier - retired;
    return (ahead != '0) && (ahead <= (enqueued - retired));
  endfunction

  function automatic logic names_queue(input logic valid, input port_id_t src, input vc_id_t vc,
                                       input tlp_class_e cls, input int unsigned queue_src,
                                       input int unsigned queue_vc, input int unsigned queue_cls);
    return valid && (src == PORT_W'(queue_src)) && (vc == VC_W'(queue_vc))
        && (cls == tlp_class_e'(queue_cls));
  endfunction

  // --------------------------------------------------------------------------
  // Met barriers stay met
  // --------------------------------------------------------------------------
  // Simulation checks every request and completion queue, the prover the
  // watched one
`ifdef FORMAL
  localparam bit EVERY_QUEUE = 1'b0;
`else
  localparam bit EVERY_QUEUE = 1'b1;
`endif

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
      for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
        for (genvar cls = int'(CLASS_NP); cls < NUM_CLASSES; cls++) begin : g_cls
          if (EVERY_QUEUE || ((engine == TRACK_DEST) && (src == TRACK_SRC) && (vc == TRACK_VC)))
          begin : g_check
            qm_cand_t cand;
            logic     moved;
            logic     met;
            logic     waiting_met_q;

            assign cand  = cand_o[engine][src][vc][cls];
            assign moved = names_queue(issue_i[engine].valid, issue_i[engine].src,
                                       issue_i[engine].vc, issue_i[engine].cls, src, vc, cls)
                        || names_queue(rewind_i[engine].valid, rewind_i[engine].src,
                                       rewind_i[engine].vc, rewind_i[engine].cls, src, vc, cls);
            assign met   = !unmet(cand.entry.barrier, ret_cnt_o[src][engine][vc],
                                  enq_cnt_o[src][engine][vc]);

            always_ff @(posedge clk_i or negedge rst_ni) begin
              if (!rst_ni) begin
                waiting_met_q <= 1'b0;
              end else begin
                waiting_met_q <= cand.valid && met && !moved;
              end
            end

            `GSW_FV_ASSERT(met_stays_met, !waiting_met_q || (cand.valid && met))
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unmet barriers are judged unmet
  // --------------------------------------------------------------------------
  // A request that becomes its queue's candidate at its enqueue, with the
  // enqueue count as its barrier, is followed until it leaves the candidate
  order_cnt_t [NUM_PORTS-1:0] enq_count_now;

  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_now
    assign enq_count_now[src] = enq_cnt_o[src][enq_i[src].desc.dest][enq_i[src].desc.egr_vc];
  end

  port_id_t   track_src;
  dest_id_t   track_dest;
  vc_id_t     track_vc;
  enq_t       enq;
  order_cnt_t enq_count;
  order_cnt_t ret_count;
  logic       posted_q;
  logic       request_q;
  order_cnt_t barrier_q;
  hdr_idx_t   request_idx_q;
  tlp_class_e request_cls_q;
  logic       request_leave;

  gsw_qm_order_track #(
    .TRACK_SRC (TRACK_SRC),
    .TRACK_DEST(TRACK_DEST),
    .TRACK_VC  (TRACK_VC)
  ) u_track (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enq_i          (enq_i),
    .barrier_i      (enq_count_now),
    .posted_ret_i   (posted_ret_i),
    .settle_i       (settle_i),
    .enq_cnt_i      (enq_cnt_o),
    .ret_cnt_i      (ret_cnt_o),
    .request_leave_i(request_leave),
    .track_src_o    (track_src),
    .track_dest_o   (track_dest),
    .track_vc_o     (track_vc),
    .enq_o          (enq),
    .enq_count_o    (enq_count),
    .ret_count_o    (ret_count),
    .posted_o       (posted_q),
    .posted_id_o    (),
    .request_o      (request_q),
    .barrier_o      (barrier_q),
    .request_id_o   (),
    .request_idx_o  (request_idx_q),
    .request_cls_o  (request_cls_q)
  );

  qm_cand_t candidate;
  logic     candidate_is_request;
  logic     candidate_moved;
  logic     request_first_q;
  logic     followed;

  assign candidate            = cand_o[track_dest][track_src][track_vc][request_cls_q];
  assign candidate_is_request = candidate.valid && (candidate.entry.idx == request_idx_q);
  assign candidate_moved      = names_queue(issue_i[track_dest].valid, issue_i[track_dest].src,
                                            issue_i[track_dest].vc, issue_i[track_dest].cls,
                                            track_src, track_vc, request_cls_q)
                             || names_queue(rewind_i[track_dest].valid, rewind_i[track_dest].src,
                                            rewind_i[track_dest].vc, rewind_i[track_dest].cls,
                                            track_src, track_vc, request_cls_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_first_q <= 1'b0;
    end else begin
      request_first_q <= enq.valid && (enq.desc.dest == track_dest)
                      && (enq.desc.egr_vc == track_vc) && (enq.desc.cls != CLASS_P)
                      && !request_q;
    end
  end

  // A request that was linked behind its queue's candidate is let go
  assign followed      = request_q && candidate_is_request
                      && (!request_first_q || (candidate.entry.barrier == barrier_q));
  assign request_leave = request_q && (!followed || candidate_moved);

  `GSW_FV_ASSERT(unmet_judged_unmet,
                 !(followed && posted_q) || unmet(candidate.entry.barrier, ret_count, enq_count))
  `GSW_FV_ASSERT(candidate_keeps_barrier,
                 !(followed && posted_q) || (candidate.entry.barrier == barrier_q))
  `GSW_FV_ASSERT(followed_stays_candidate, !(request_q && !request_first_q) || followed)

endmodule

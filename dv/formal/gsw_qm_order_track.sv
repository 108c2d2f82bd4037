// ============================================================================
// gsw_qm_order_track.sv : tracked posted request and later request
// ============================================================================

`include "gsw_fv.svh"

module gsw_qm_order_track
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
#(
  parameter int unsigned TRACK_SRC  = 0,
  parameter int unsigned TRACK_DEST = 0,
  parameter int unsigned TRACK_VC   = 0
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  enq_t        [NUM_PORTS-1:0]                             enq_i,
  input  order_cnt_t  [NUM_PORTS-1:0]                             barrier_i,
  input  posted_ret_t [NUM_ENGINES-1:0]                           posted_ret_i,
  input  logic        [NUM_PORTS-1:0]                             settle_i,
  input  order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] enq_cnt_i,
  input  order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] ret_cnt_i,
  input  logic                                                    request_leave_i,

  output port_id_t                                                track_src_o,
  output dest_id_t                                                track_dest_o,
  output vc_id_t                                                  track_vc_o,
  output enq_t                                                    enq_o,
  output order_cnt_t                                              enq_count_o,
  output order_cnt_t                                              ret_count_o,
  output logic                                                    posted_o,
  output logic        [15:0]                                      posted_id_o,
  output logic                                                    request_o,
  output order_cnt_t                                              barrier_o,
  output logic        [15:0]                                      request_id_o,
  output hdr_idx_t                                                request_idx_o,
  output tlp_class_e                                              request_cls_o
);

  // --------------------------------------------------------------------------
  // Interface rules
  // --------------------------------------------------------------------------
  // A posted removal has a posted request behind it, and a source never has
  // more than its partition of headers outstanding
  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
    `GSW_FV_ASSUME(class_known, !enq_i[src].valid || (enq_i[src].desc.cls != tlp_class_e'(2'd3)))
    `GSW_FV_ASSUME(dest_known, !enq_i[src].valid || (enq_i[src].desc.dest < DEST_W'(NUM_DESTS)))
    `GSW_FV_ASSUME(partition_bound,
                   !(enq_i[src].valid && (enq_i[src].desc.cls == CLASS_P))
                   || ((enq_cnt_i[src][enq_i[src].desc.dest][enq_i[src].desc.egr_vc]
                        - ret_cnt_i[src][enq_i[src].desc.dest][enq_i[src].desc.egr_vc])
                       < ORDER_CNT_W'(HDR_ENTRIES)))
  end

  for (genvar dest = 0; dest < NUM_ENGINES; dest++) begin : g_dest
    `GSW_FV_ASSUME(retire_enqueued,
                   !posted_ret_i[dest].valid
                   || (enq_cnt_i[posted_ret_i[dest].src][dest][posted_ret_i[dest].vc]
                       != ret_cnt_i[posted_ret_i[dest].src][dest][posted_ret_i[dest].vc]))
  end

  // A broadcast copy settles behind the posted requests of port 0 ahead of
  // it, and the settle table bounds the copies owed
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_settle
    if (port == UPSTREAM_PORT) begin : g_up
      `GSW_FV_ASSUME(no_upstream_settle, !settle_i[port])
    end else begin : g_down
      `GSW_FV_ASSUME(copy_bound,
                     !(enq_i[UPSTREAM_PORT].valid
                       && (enq_i[UPSTREAM_PORT].desc.dest == DEST_W'(INTERNAL_DEST))
                       && gsw_tlp_pkg::copied_broadcast(enq_i[UPSTREAM_PORT].desc))
                     || ((enq_cnt_i[UPSTREAM_PORT][port][0] - ret_cnt_i[UPSTREAM_PORT][port][0])
                         < ORDER_CNT_W'(HDR_ENTRIES + BCAST_SETTLE_DEPTH)))
      `GSW_FV_ASSUME(settle_enqueued,
                     !settle_i[port]
                     || ((enq_cnt_i[UPSTREAM_PORT][port][0] - ret_cnt_i[UPSTREAM_PORT][port][0])
                         > ORDER_CNT_W'(posted_ret_i[port].valid
                                        && (posted_ret_i[port].src == PORT_W'(UPSTREAM_PORT))
                                        && (posted_ret_i[port].vc == '0))))
    end
  end

  // --------------------------------------------------------------------------
  // Watched queue
  // --------------------------------------------------------------------------
  // One source, destination and VC is watched. A posted request of it and a
  // later non-posted request or completion of it are tracked, each chosen at
  // an enqueue.
  logic     posted_q;
  logic     request_q;
  port_id_t track_src;
  dest_id_t track_dest;
  vc_id_t   track_vc;
  logic     pick_posted;
  logic     pick_request;
  logic     drop_request;
  logic     posted_start;
  logic     request_start;

`ifdef FORMAL
  // The prover watches the queue given by the parameters, and the picks are
  // left undriven, so it chooses them freely
  logic pick_posted_any;
  logic pick_request_any;
  logic drop_request_any;

  assign track_src    = PORT_W'(TRACK_SRC);
  assign track_dest   = DEST_W'(TRACK_DEST);
  assign track_vc     = VC_W'(TRACK_VC);
  assign pick_posted  = pick_posted_any;
  assign pick_request = pick_request_any;
  assign drop_request = drop_request_any;
`else
  port_id_t track_src_q;
  dest_id_t track_dest_q;
  vc_id_t   track_vc_q;
  logic     pick_posted_q;
  logic     pick_request_q;
  logic     drop_request_q;

  always_ff @(posedge clk_i) begin
    pick_posted_q  <= ($urandom & 32'h7) == '0;
    pick_request_q <= ($urandom & 32'h3) == '0;
    drop_request_q <= ($urandom & 32'hff) == '0;
  end

  // A new queue is watched each time both tracked requests are gone. It is
  // never changed in a cycle that starts tracking a request, because that
  // request and its counts belong to the queue watched until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_src_q  <= '0;
      track_dest_q <= '0;
      track_vc_q   <= '0;
    end else if (!posted_q && !request_q && !posted_start && !request_start
                 && (($urandom & 32'h3f) == '0)) begin
      track_src_q  <= PORT_W'($urandom_range(NUM_PORTS - 1));
      track_dest_q <= DEST_W'($urandom_range(NUM_DESTS - 1));
      track_vc_q   <= VC_W'($urandom_range(NUM_VCS - 1));
    end
  end

  assign track_src    = track_src_q;
  assign track_dest   = track_dest_q;
  assign track_vc     = track_vc_q;
  assign pick_posted  = pick_posted_q;
  assign pick_request = pick_request_q;
  assign drop_request = drop_request_q;
`endif

  enq_t       enq;
  logic       enq_hit;
  logic       ret_hit;
  logic       settle_hit;
  order_cnt_t ret_step;
  order_cnt_t enq_count;
  order_cnt_t ret_count;
  order_cnt_t outstanding;

  assign enq         = enq_i[track_src];
  assign enq_hit     = enq.valid && (enq.desc.dest == track_dest) && (enq.desc.egr_vc == track_vc);
  assign ret_hit     = posted_ret_i[track_dest].valid && (posted_ret_i[track_dest].src == track_src)
                    && (posted_ret_i[track_dest].vc == track_vc);
  assign settle_hit  = (track_src == PORT_W'(UPSTREAM_PORT)) && (track_dest < DEST_W'(NUM_PORTS))
                    && (track_vc == '0) && settle_i[track_dest[PORT_W-1:0]];
  assign ret_step    = ORDER_CNT_W'(ret_hit) + ORDER_CNT_W'(settle_hit);
  assign enq_count   = enq_cnt_i[track_src][track_dest][track_vc];
  assign ret_count   = ret_cnt_i[track_src][track_dest][track_vc];
  assign outstanding = enq_count - ret_count;

  // --------------------------------------------------------------------------
  // Tracked posted request and the posted requests ahead of it
  // --------------------------------------------------------------------------
  order_cnt_t  posted_ahead_q;
  logic [15:0] posted_id_q;
  logic        posted_leave;

  assign posted_start = enq_hit && (enq.desc.cls == CLASS_P) && pick_posted && !posted_q
                     && !request_q;
  assign posted_leave = posted_q && (ret_step > posted_ahead_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q       <= 1'b0;
      posted_ahead_q <= '0;
      posted_id_q    <= '0;
    end else if (posted_start) begin
      posted_q       <= 1'b1;
      posted_ahead_q <= outstanding - ret_step;
      posted_id_q    <= enq.desc.order_id;
    end else if (posted_leave) begin
      posted_q <= 1'b0;
    end else if (posted_q) begin
      posted_ahead_q <= posted_ahead_q - ret_step;
    end
  end

  // --------------------------------------------------------------------------
  // Tracked request
  // --------------------------------------------------------------------------
  // A posted request is only chosen while no request is tracked, so a tracked
  // posted request is always ahead of the tracked request
  order_cnt_t  barrier_q;
  logic [15:0] request_id_q;
  hdr_idx_t    request_idx_q;
  tlp_class_e  request_cls_q;

  assign request_start = enq_hit && (enq.desc.cls != CLASS_P) && pick_request && !request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      barrier_q     <= '0;
      request_id_q  <= '0;
      request_idx_q <= '0;
      request_cls_q <= CLASS_NP;
    end else if (request_start) begin
      request_q     <= 1'b1;
      barrier_q     <= barrier_i[track_src];
      request_id_q  <= enq.desc.order_id;
      request_idx_q <= enq.idx;
      request_cls_q <= enq.desc.cls;
    end else if (drop_request || request_leave_i) begin
      request_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Counts against the tracked requests
  // --------------------------------------------------------------------------
  `GSW_FV_ASSERT(outstanding_bounded,
                 outstanding <= ORDER_CNT_W'(HDR_ENTRIES + BCAST_SETTLE_DEPTH))
  `GSW_FV_ASSERT(posted_outstanding, !posted_q || (posted_ahead_q < outstanding))
  `GSW_FV_ASSERT(barrier_covers_posted,
                 !(request_q && posted_q)
                 || (((barrier_q - ret_count) > posted_ahead_q)
                     && ((barrier_q - ret_count) <= outstanding)))
  `GSW_FV_ASSERT(request_class_known,
                 !request_q || (request_cls_q == CLASS_NP) || (request_cls_q == CLASS_CPL))

  assign track_src_o   = track_src;
  assign track_dest_o  = track_dest;
  assign track_vc_o    = track_vc;
  assign enq_o         = enq;
  assign enq_count_o   = enq_count;
  assign ret_count_o   = ret_count;
  assign posted_o      = posted_q;
  assign posted_id_o   = posted_id_q;
  assign request_o     = request_q;
  assign barrier_o     = barrier_q;
  assign request_id_o  = request_id_q;
  assign request_idx_o = request_idx_q;
  assign request_cls_o = request_cls_q;

endmodule

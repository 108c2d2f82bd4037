// ============================================================================
// gsw_qm_order_props.sv : posted ordering barrier properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_qm_order_props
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
  input enq_t        [NUM_PORTS-1:0]                               enq_i,
  input order_cnt_t  [NUM_PORTS-1:0]                               enq_barrier_o,
  input posted_ret_t [NUM_ENGINES-1:0]                             posted_ret_i,
  input logic        [NUM_PORTS-1:0]                               settle_i,
  input order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   enq_cnt_o,
  input order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   ret_cnt_o,
  input logic        [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   id_uniform_o,
  input logic        [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value_o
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
                   || ((enq_cnt_o[src][enq_i[src].desc.dest][enq_i[src].desc.egr_vc]
                        - ret_cnt_o[src][enq_i[src].desc.dest][enq_i[src].desc.egr_vc])
                       < ORDER_CNT_W'(HDR_ENTRIES)))
  end

  for (genvar dest = 0; dest < NUM_ENGINES; dest++) begin : g_dest
    `GSW_FV_ASSUME(retire_enqueued,
                   !posted_ret_i[dest].valid
                   || (enq_cnt_o[posted_ret_i[dest].src][dest][posted_ret_i[dest].vc]
                       != ret_cnt_o[posted_ret_i[dest].src][dest][posted_ret_i[dest].vc]))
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
                     || ((enq_cnt_o[UPSTREAM_PORT][port][0] - ret_cnt_o[UPSTREAM_PORT][port][0])
                         < ORDER_CNT_W'(HDR_ENTRIES + BCAST_SETTLE_DEPTH)))
      `GSW_FV_ASSUME(settle_enqueued,
                     !settle_i[port]
                     || ((enq_cnt_o[UPSTREAM_PORT][port][0] - ret_cnt_o[UPSTREAM_PORT][port][0])
                         > ORDER_CNT_W'(posted_ret_i[port].valid
                                        && (posted_ret_i[port].src == PORT_W'(UPSTREAM_PORT))
                                        && (posted_ret_i[port].vc == '0))))
    end
  end

  // --------------------------------------------------------------------------
  // Tracked queue and requests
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

  // A new queue is watched each time both tracked requests are gone
  always_ff @(posedge clk_i) begin
    pick_posted_q  <= ($urandom & 32'h7) == '0;
    pick_request_q <= ($urandom & 32'h3) == '0;
    drop_request_q <= ($urandom & 32'hff) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_src_q  <= '0;
      track_dest_q <= '0;
      track_vc_q   <= '0;
    end else if (!posted_q && !request_q && (($urandom & 32'h3f) == '0)) begin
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
  assign enq_count   = enq_cnt_o[track_src][track_dest][track_vc];
  assign ret_count   = ret_cnt_o[track_src][track_dest][track_vc];
  assign outstanding = enq_count - ret_count;

  // Tracked posted request and the posted requests ahead of it
  order_cnt_t  posted_ahead_q;
  logic [15:0] posted_id_q;
  logic        posted_start;
  logic        posted_leave;
  order_cnt_t  barrier_q;
  logic [15:0] request_id_q;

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

  // Tracked request, with the barrier it recorded. A posted request is
  // only chosen while no request is tracked, so a tracked posted request is
  // always ahead of the tracked request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q    <= 1'b0;
      barrier_q    <= '0;
      request_id_q <= '0;
    end else if (enq_hit && (enq.desc.cls != CLASS_P) && pick_request && !request_q) begin
      request_q    <= 1'b1;
      barrier_q    <= enq_barrier_o[track_src];
      request_id_q <= enq.desc.order_id;
    end else if (drop_request) begin
      request_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Ordering
  // --------------------------------------------------------------------------
  // The egress takes a barrier as met when the retired count has reached it
  // in the modulo sense, and takes ID-based Ordering as allowed when every
  // posted request ahead carries one ID, other than the request's own
  order_cnt_t gap;
  logic       barrier_met;
  logic       ido_allowed;

  assign gap         = ret_count - barrier_q;
  assign barrier_met = !gap[ORDER_CNT_W-1];
  assign ido_allowed = id_uniform_o[track_src][track_dest][track_vc]
                    && (id_value_o[track_src][track_dest][track_vc] != request_id_q);

  `GSW_FV_ASSERT(request_behind_posted, !(request_q && posted_q) || !barrier_met)
  `GSW_FV_ASSERT(ido_behind_same_id,
                 !(request_q && posted_q && (posted_id_q == request_id_q)) || !ido_allowed)

  // Counts stay consistent with the tracked requests
  `GSW_FV_ASSERT(outstanding_bounded,
                 outstanding <= ORDER_CNT_W'(HDR_ENTRIES + BCAST_SETTLE_DEPTH))
  `GSW_FV_ASSERT(posted_outstanding, !posted_q || (posted_ahead_q < outstanding))
  `GSW_FV_ASSERT(barrier_covers_posted,
                 !(request_q && posted_q)
                 || (((barrier_q - ret_count) > posted_ahead_q)
                     && ((barrier_q - ret_count) <= outstanding)))
  `GSW_FV_ASSERT(uniform_names_posted,
                 !(posted_q && id_uniform_o[track_src][track_dest][track_vc])
                 || (id_value_o[track_src][track_dest][track_vc] == posted_id_q))

endmodule

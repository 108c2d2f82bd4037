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
  // Tracked requests
  // --------------------------------------------------------------------------
  port_id_t    track_src;
  dest_id_t    track_dest;
  vc_id_t      track_vc;
  order_cnt_t  ret_count;
  logic        posted_q;
  logic [15:0] posted_id_q;
  logic        request_q;
  order_cnt_t  barrier_q;
  logic [15:0] request_id_q;

  gsw_qm_order_track #(
    .TRACK_SRC (TRACK_SRC),
    .TRACK_DEST(TRACK_DEST),
    .TRACK_VC  (TRACK_VC)
  ) u_track (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enq_i          (enq_i),
    .barrier_i      (enq_barrier_o),
    .posted_ret_i   (posted_ret_i),
    .settle_i       (settle_i),
    .enq_cnt_i      (enq_cnt_o),
    .ret_cnt_i      (ret_cnt_o),
    .request_leave_i(1'b0),
    .track_src_o    (track_src),
    .track_dest_o   (track_dest),
    .track_vc_o     (track_vc),
    .enq_o          (),
    .enq_count_o    (),
    .ret_count_o    (ret_count),
    .posted_o       (posted_q),
    .posted_id_o    (posted_id_q),
    .request_o      (request_q),
    .barrier_o      (barrier_q),
    .request_id_o   (request_id_q),
    .request_idx_o  (),
    .request_cls_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
  `GSW_FV_ASSERT(uniform_names_posted,
                 !(posted_q && id_uniform_o[track_src][track_dest][track_vc])
                 || (id_value_o[track_src][track_dest][track_vc] == posted_id_q))

endmodule

// ============================================================================
// gsw_fv_qm_barrier.sv : proof harness of the queue candidates' barriers
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_qm_barrier
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
#(
  parameter int unsigned TRACK_SRC  = 0,
  parameter int unsigned TRACK_DEST = 0,
  parameter int unsigned TRACK_VC   = 0
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input enq_t        [NUM_PORTS-1:0]   enq_i,
  input ing_fin_t    [NUM_PORTS-1:0]   fin_i,
  input qm_sel_t     [NUM_ENGINES-1:0] issue_i,
  input qm_sel_t     [NUM_ENGINES-1:0] retire_i,
  input qm_rewind_t  [NUM_ENGINES-1:0] rewind_i,
  input posted_ret_t [NUM_ENGINES-1:0] posted_ret_i,
  input order_cnt_t  [NUM_PORTS-1:0]   fence_cnt_i,
  input logic        [NUM_PORTS-1:0]   settle_i,
  input fin_query_t  [NUM_ENGINES-1:0] fin_query_i
);

  qm_cand_array_t [NUM_ENGINES-1:0]                          cand;
  fin_state_t     [NUM_ENGINES-1:0]                          fin_state;
  logic           [NUM_ENGINES-1:0]                          queues_empty;
  order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] enq_cnt;
  order_cnt_t     [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] ret_cnt;
  logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0] id_uniform;
  logic           [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value;

  // Reset first
  `GSW_FV_RESET_FIRST()

  gsw_qm u_qm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_i         (enq_i),
    .fin_i         (fin_i),
    .cand_o        (cand),
    .issue_i       (issue_i),
    .retire_i      (retire_i),
    .rewind_i      (rewind_i),
    .posted_ret_i  (posted_ret_i),
    .fence_cnt_i   (fence_cnt_i),
    .settle_i      (settle_i),
    .fin_query_i   (fin_query_i),
    .fin_state_o   (fin_state),
    .queues_empty_o(queues_empty),
    .enq_cnt_o     (enq_cnt),
    .ret_cnt_o     (ret_cnt),
    .id_uniform_o  (id_uniform),
    .id_value_o    (id_value)
  );

  gsw_qm_barrier_props #(
    .TRACK_SRC (TRACK_SRC),
    .TRACK_DEST(TRACK_DEST),
    .TRACK_VC  (TRACK_VC)
  ) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enq_i       (enq_i),
    .posted_ret_i(posted_ret_i),
    .settle_i    (settle_i),
    .cand_o      (cand),
    .issue_i     (issue_i),
    .rewind_i    (rewind_i),
    .enq_cnt_o   (enq_cnt),
    .ret_cnt_o   (ret_cnt)
  );

endmodule

// ============================================================================
// gsw_fv_qm_order.sv : proof harness of the ordering counts
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_qm_order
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
  input posted_ret_t [NUM_ENGINES-1:0] posted_ret_i,
  input logic        [NUM_PORTS-1:0]   settle_i
);

  order_cnt_t [NUM_PORTS-1:0]                               enq_barrier;
  /* verilator lint_off UNUSEDSIGNAL */
  order_cnt_t                                               bcast_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  order_cnt_t [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   enq_cnt;
  order_cnt_t [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   ret_cnt;
  logic       [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   id_uniform;
  logic       [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value;

  // Reset first
  `GSW_FV_RESET_FIRST()

  gsw_qm_order u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enq_i        (enq_i),
    .enq_barrier_o(enq_barrier),
    .posted_ret_i (posted_ret_i),
    .settle_i     (settle_i),
    .bcast_cnt_o  (bcast_cnt),
    .enq_cnt_o    (enq_cnt),
    .ret_cnt_o    (ret_cnt),
    .id_uniform_o (id_uniform),
    .id_value_o   (id_value)
  );

  gsw_qm_order_props #(
    .TRACK_SRC (TRACK_SRC),
    .TRACK_DEST(TRACK_DEST),
    .TRACK_VC  (TRACK_VC)
  ) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enq_i        (enq_i),
    .enq_barrier_o(enq_barrier),
    .posted_ret_i (posted_ret_i),
    .settle_i     (settle_i),
    .enq_cnt_o    (enq_cnt),
    .ret_cnt_o    (ret_cnt),
    .id_uniform_o (id_uniform),
    .id_value_o   (id_value)
  );

endmodule

// ============================================================================
// gsw_fv_replay.sv : proof harness of the replay store
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_replay
  import gsw_pkg::*;
#(
  parameter int unsigned WINDOW = 4
) (
  input logic      clk_i,
  input logic      rst_ni,
  input logic      flush_i,
  input logic      wr_valid_i,
  input tlp_beat_t wr_beat_i,
  input logic [7:0] wr_len_i,
  input seq_num_t  wr_seq_i,
  input logic      purge_valid_i,
  input seq_num_t  purge_seq_i,
  input logic      replay_go_i,
  input logic      replay_stop_i,
  input logic      replay_pop_i
);

  localparam int unsigned LEN_W = 8;
  localparam int unsigned PTR_W = 12;

  logic [PTR_W-1:0] room;
  logic             purge_busy;
  logic             replay_busy;
  tlp_beat_t        replay_beat;

  // Reset first
  `GSW_FV_RESET_FIRST()

  // Connections the unit and its properties share
  `define FV_REPLAY_PORTS \
    .clk_i        (clk_i), \
    .rst_ni       (rst_ni), \
    .flush_i      (flush_i), \
    .wr_valid_i   (wr_valid_i), \
    .wr_beat_i    (wr_beat_i), \
    .wr_len_i     (wr_len_i), \
    .wr_seq_i     (wr_seq_i), \
    .room_o       (room), \
    .purge_valid_i(purge_valid_i), \
    .purge_seq_i  (purge_seq_i), \
    .purge_busy_o (purge_busy), \
    .replay_go_i  (replay_go_i)

  gsw_replay #(
    .LEN_W(LEN_W),
    .PTR_W(PTR_W)
  ) u_dut (
    `FV_REPLAY_PORTS,
    .replay_stop_i(replay_stop_i),
    .replay_busy_o(replay_busy),
    .replay_beat_o(replay_beat),
    .replay_pop_i (replay_pop_i)
  );

  gsw_replay_props #(
    .LEN_W  (LEN_W),
    .PTR_W  (PTR_W),
    .WINDOW (WINDOW),
    .CHECKED(WINDOW)
  ) u_props (
    `FV_REPLAY_PORTS,
    .replay_busy_o(replay_busy),
    .wr_ptr_i     (u_dut.wr_ptr_q),
    .start_ptr_i  (u_dut.start_ptr_q),
    .tail_i       (u_dut.tail_q),
    .head_i       (u_dut.head_q),
    .purge_read_i (u_dut.purge_rd_q),
    .index_i      (u_dut.u_index.g_array.mem_q),
    .index_rdata_i(u_dut.index_rdata)
  );

  `undef FV_REPLAY_PORTS

endmodule

// ============================================================================
// gsw_replay_props.sv : replay store purge and accounting properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_replay_props
  import gsw_pkg::*;
#(
  parameter  int unsigned LEN_W       = 8,
  parameter  int unsigned PTR_W       = 12,
  parameter  int unsigned WINDOW      = 1 << SEQ_W,
  parameter  int unsigned CHECKED     = 2,
  localparam int unsigned INDEX_DEPTH = 512
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   flush_i,
  input logic                   wr_valid_i,
  input tlp_beat_t              wr_beat_i,
  input logic       [LEN_W-1:0] wr_len_i,
  input seq_num_t               wr_seq_i,
  input logic       [PTR_W-1:0] room_o,
  input logic                   purge_valid_i,
  input seq_num_t               purge_seq_i,
  input logic                   purge_busy_o,
  input logic                   replay_go_i,
  input logic                   replay_busy_o,

  // Pointers and end index of the store
  input logic       [PTR_W-1:0] wr_ptr_i,
  input logic       [PTR_W-1:0] start_ptr_i,
  input logic       [PTR_W-1:0] tail_i,
  input logic       [PTR_W-1:0] head_i,
  input logic                   purge_read_i,
  input logic       [PTR_W-1:0] index_i      [INDEX_DEPTH],
  input logic       [PTR_W-1:0] index_rdata_i
);

  localparam int unsigned RAM_DWS     = 2048;
  localparam int unsigned CAPACITY    = RAM_DWS - 2 * LANES;
  localparam int unsigned MIN_TLP_DWS = 4;
  localparam int unsigned MAX_TLP_DWS = 1 + 4 + MAX_PAYLOAD_DW + 1;
  localparam int unsigned INDEX_W     = $clog2(INDEX_DEPTH);
  localparam int unsigned WINDOW_W    = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // --------------------------------------------------------------------------
  // Reference store
  // --------------------------------------------------------------------------
  // Pointers count DWs modulo the pointer width. The end of every stored TLP
  // is kept by sequence number, and the head is the end of the last TLP
  // acknowledged.
  logic       in_tlp_q;
  logic [LEN_W-1:0] len_q;
  logic [LEN_W-1:0] dws_q;
  ptr_t       wr_q;
  ptr_t       start_q;
  ptr_t       tail_q;
  ptr_t       head_q;
  ptr_t       room_q;
  seq_num_t   nts_q;
  seq_num_t   ackd_q;
  logic       purge_q;
  seq_num_t   purge_seq_q;
  ptr_t       end_q [WINDOW];

  logic       [LEN_W-1:0] beat_dws;
  logic       [LEN_W-1:0] len_now;
  logic       [LEN_W-1:0] dws_now;
  ptr_t       start_now;
  ptr_t       wr_next;
  ptr_t       used;
  logic       commit;
  logic       rewind;
  seq_num_t   stored;

  assign beat_dws  = wr_beat_i.eop ? LEN_W'(wr_beat_i.eop_lane) + 1'b1 : LEN_W'(LANES);
  assign len_now   = wr_beat_i.sop ? wr_len_i : len_q;
  assign dws_now   = wr_beat_i.sop ? '0 : dws_q;
  assign start_now = wr_beat_i.sop ? wr_q : start_q;
  assign commit    = wr_valid_i && wr_beat_i.eop && !wr_beat_i.nullify;
  assign rewind    = wr_valid_i && wr_beat_i.eop && wr_beat_i.nullify;
  assign wr_next   = !wr_valid_i ? wr_q : rewind ? start_now : wr_q + ptr_t'(beat_dws);
  assign used      = wr_q - head_q;
  assign stored    = nts_q - ackd_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tlp_q    <= 1'b0;
      len_q       <= '0;
      dws_q       <= '0;
      wr_q        <= '0;
      start_q     <= '0;
      tail_q      <= '0;
      head_q      <= '0;
      room_q      <= ptr_t'(CAPACITY);
      nts_q       <= '0;
      ackd_q      <= '1;
      purge_q     <= 1'b0;
      purge_seq_q <= '0;
    end else if (flush_i) begin
      in_tlp_q    <= 1'b0;
      wr_q        <= '0;
      start_q     <= '0;
      tail_q      <= '0;
      head_q      <= '0;
      room_q      <= ptr_t'(CAPACITY);
      nts_q       <= '0;
      ackd_q      <= '1;
      purge_q     <= 1'b0;
    end else begin
      room_q <= (used >= ptr_t'(CAPACITY)) ? '0 : ptr_t'(CAPACITY) - used;
      wr_q   <= wr_next;

      // Beats
      if (wr_valid_i) begin
        in_tlp_q <= !wr_beat_i.eop;
        len_q    <= len_now;
        dws_q    <= dws_now + beat_dws;
        start_q  <= start_now;
      end
      if (commit) begin
        tail_q <= wr_next;
        nts_q  <= nts_q + 1'b1;
      end

      // Purges take the index read and then the head
      purge_q <= purge_valid_i;
      if (purge_valid_i) begin
        ackd_q      <= purge_seq_i;
        purge_seq_q <= purge_seq_i;
      end
      if (purge_q) begin
        head_q <= end_q[WINDOW_W'(purge_seq_q)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_i && commit) begin
      end_q[WINDOW_W'(nts_q)] <= wr_next;
    end
  end

  // --------------------------------------------------------------------------
  // Interface rules
  // --------------------------------------------------------------------------
  // Beats come as whole TLPs numbered in order, of the length given at the
  // start, and a TLP starts only with room for it and with fewer than WINDOW
  // unacknowledged. An acknowledgement names a stored TLP. Nothing is written
  // while a replay runs, and a replay starts idle between TLPs.
  seq_num_t purge_ahead;

  assign purge_ahead = purge_seq_i - ackd_q;

  `GSW_FV_ASSUME(write_outside_flush, !(flush_i && wr_valid_i))
  `GSW_FV_ASSUME(beats_framed, !wr_valid_i || (wr_beat_i.sop == !in_tlp_q))
  `GSW_FV_ASSUME(length_known,
                 !(wr_valid_i && wr_beat_i.sop)
                 || ((wr_len_i >= LEN_W'(MIN_TLP_DWS)) && (wr_len_i <= LEN_W'(MAX_TLP_DWS))))
  `GSW_FV_ASSUME(beats_fill_length,
                 !wr_valid_i || (wr_beat_i.eop && wr_beat_i.nullify)
                 || (wr_beat_i.eop ? (dws_now + beat_dws == len_now)
                                   : (dws_now + beat_dws < len_now)))
  `GSW_FV_ASSUME(sequence_in_order, !wr_valid_i || (wr_seq_i == nts_q))
  `GSW_FV_ASSUME(start_with_room,
                 !(wr_valid_i && wr_beat_i.sop)
                 || ((ptr_t'(wr_len_i) <= room_o) && (stored < seq_num_t'(WINDOW - 1))))
  `GSW_FV_ASSUME(purge_stored,
                 !(purge_valid_i && !flush_i)
                 || ((purge_ahead != '0) && (purge_ahead <= stored)))
  `GSW_FV_ASSUME(no_write_in_replay, !(wr_valid_i && (replay_busy_o || replay_go_i)))
  `GSW_FV_ASSUME(replay_when_idle,
                 !replay_go_i || (!replay_busy_o && !purge_busy_o && !in_tlp_q))

  // --------------------------------------------------------------------------
  // Purge and accounting
  // --------------------------------------------------------------------------
  // The head moves to the end of exactly the acknowledged TLP, so every TLP up
  // to it is freed and every later one kept, and room follows the pointers
  `GSW_FV_ASSERT(head_at_acknowledged, head_i == head_q)
  `GSW_FV_ASSERT(tail_at_committed, tail_i == tail_q)
  `GSW_FV_ASSERT(write_pointer, wr_ptr_i == wr_q)
  `GSW_FV_ASSERT(start_pointer, !in_tlp_q || (start_ptr_i == start_q))
  `GSW_FV_ASSERT(room_from_pointers, room_o == room_q)
  `GSW_FV_ASSERT(purge_read_end, !purge_q || (index_rdata_i == end_q[WINDOW_W'(purge_seq_q)]))

  // The window stays within the reference store
  `GSW_FV_ASSERT(window_bounded,
                 (stored <= seq_num_t'(WINDOW - 1))
                 && (!in_tlp_q || (stored < seq_num_t'(WINDOW - 1))))
  `GSW_FV_ASSERT(purge_names_acknowledged, !purge_q || (purge_seq_q == ackd_q))
  `GSW_FV_ASSERT(purge_read_pending, purge_read_i == purge_q)
  `GSW_FV_ASSERT(purge_busy_while_read, purge_busy_o == (purge_valid_i || purge_q))

  // The end index holds the end of the oldest stored TLPs
  for (genvar slot = 0; slot < CHECKED; slot++) begin : g_slot
    seq_num_t seq;

    assign seq = ackd_q + 1'b1 + seq_num_t'(slot);

    `GSW_FV_ASSERT(index_holds_end,
                   (seq_num_t'(slot) >= stored)
                   || (index_i[INDEX_W'(seq)] == end_q[WINDOW_W'(seq)]))
  end

endmodule

// ============================================================================
// gsw_dl_tx.sv : transmit data link layer
// ============================================================================

`include "gsw_assert.svh"

module gsw_dl_tx
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // PHY
  output phy_beat_t phy_tx_o,
  input  logic      phy_tx_ready_i,

  // Link control
  input  logic      link_up_i = 1'b1,
  input  dl_state_e dl_state_i,
  input  logic      start_ok_i,
  output logic      start_waiting_o,

  // Egress transaction layer
  input  tlp_beat_t tlp_i,
  output logic      tlp_ready_o,

  // Ack and Nak to send
  input  logic     acknak_valid_i,
  input  logic     acknak_nak_i,
  input  seq_num_t acknak_seq_i,
  output logic     acknak_taken_o,

  // Received DLLPs
  input gsw_dllp_pkg::dllp_t [DLLP_SLOTS-1:0] dllp_i,

  // Flow control DLLPs to send
  input  logic   fc_dllp_valid_i,
  input  logic   fc_dllp_urgent_i,
  input  dword_t fc_dllp_body_i,
  output logic   fc_dllp_taken_o,

  // Settings and events
  input  logic [15:0] replay_limit_i,
  output logic        retrain_req_o,
  output logic        replay_timeout_o,
  output logic        replay_rollover_o,
  output logic        dl_protocol_o,
  output logic        replay_o,
  output logic        nak_rx_o,
  output logic        nak_tx_o,
  output logic        tlp_sent_o
);

  import gsw_dllp_pkg::DLLP_KIND_ACK;
  import gsw_dllp_pkg::DLLP_KIND_NAK;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned LEN_W = 8;
  localparam int unsigned PTR_W = 12;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PIPE_STAGES = 2;
  localparam int unsigned PIPE_CNT_W = $clog2(PIPE_STAGES + 1);
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned REPLAY_NUM_W = 2;
  localparam int unsigned SEQ_RANGE = 1 << SEQ_W;

  // The unacknowledged count is registered one commit late, so the limit of
  // 2,047 outstanding (NEXT_TRANSMIT_SEQ - ACKD_SEQ below 2,048) is taken one
  // lower.
  localparam seq_num_t UNACKED_LIMIT = seq_num_t'(SEQ_RANGE / 2 - 2);

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  logic active_q;
  logic active_prev_q;
  logic flush;
  logic alive_q;
  logic dllp_enable_q;

  // The link state is taken through a register, so every unit sees a change
  // in the same cycle. Handshakes stay closed in the cycle in which reset is
  // released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      active_q      <= 1'b0;
      active_prev_q <= 1'b0;
      dllp_enable_q <= 1'b0;
    end else begin
      alive_q       <= 1'b1;
      active_q      <= dl_state_i == DL_ACTIVE;
      active_prev_q <= active_q;
      dllp_enable_q <= dl_state_i != DL_INACTIVE;
    end
  end

  assign flush = !active_q;

  // --------------------------------------------------------------------------
  // Input register and stored length
  // --------------------------------------------------------------------------
  hdr_dw0_t              in_dw0;
  logic      [LEN_W-1:0] in_hdr_dws;
  logic      [LEN_W-1:0] in_len;
  logic                  in_valid_q;
  tlp_beat_t             in_q;
  logic      [LEN_W-1:0] in_len_q;
  logic                  in_pop;
  logic                  in_tlp_q;
  logic                  sink_q;

  // Stored DWs: sequence DW, header, payload and digest
  assign in_dw0      = hdr_dw0_t'(tlp_i.data[1]);
  assign in_hdr_dws  = fmt_is_4dw(in_dw0.fmt) ? LEN_W'(4) : LEN_W'(3);
  assign in_len      = LEN_W'(1) + in_hdr_dws + LEN_W'(payload_dw(in_dw0)) + LEN_W'(in_dw0.td);

  assign tlp_ready_o = alive_q && (!in_valid_q || in_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (tlp_ready_o) begin
      in_valid_q <= tlp_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tlp_ready_o && tlp_i.valid) begin
      in_q     <= tlp_i;
      in_len_q <= in_len;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence state
  // --------------------------------------------------------------------------
  seq_num_t nts_q;
  seq_num_t last_seq_q;
  seq_num_t ackd_q;
  seq_num_t ackd_d;
  seq_num_t unacked_q;
  logic     new_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nts_q      <= '0;
      last_seq_q <= '1;
      ackd_q     <= '1;
      unacked_q  <= '0;
    end else if (flush) begin
      nts_q      <= '0;
      last_seq_q <= '1;
      ackd_q     <= '1;
      unacked_q  <= '0;
    end else begin
      if (new_commit) begin
        nts_q      <= nts_q + 1'b1;
        last_seq_q <= nts_q;
      end
      ackd_q    <= ackd_d;
      unacked_q <= last_seq_q - ackd_q;
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  logic                       credit_ok;
  logic      [ OUT_CNT_W-1:0] out_count;
  logic      [PIPE_CNT_W-1:0] pipe_count;
  logic                       token_pending_q;
  logic                       issue_token;
  logic                       issue_replay;
  logic                       issue_new;
  logic                       issue_beat;
  logic                       sop_allowed;
  logic                       replay_pending_q;
  logic                       replay_busy;
  logic      [     PTR_W-1:0] room;
  tlp_beat_t                  replay_beat;
  tlp_beat_t                  new_beat;
  tlp_beat_t                  issued;

  assign credit_ok = (OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(pipe_count)
                   < (OUT_CNT_W + 1)'(OUT_DEPTH);

  assign sop_allowed = !replay_pending_q && !replay_busy
                    && ((PTR_W)'(in_len_q) <= room) && (unacked_q < UNACKED_LIMIT);

  assign issue_new = active_q && in_valid_q && !sink_q && !replay_beat.valid
                   && !token_pending_q && credit_ok && (in_tlp_q || sop_allowed);

  assign issue_token = token_pending_q && credit_ok;
  assign issue_replay = active_q && replay_beat.valid && !token_pending_q && credit_ok;
  assign issue_beat = issue_replay || issue_new;
  assign in_pop = in_valid_q && (issue_new || sink_q);
  assign new_commit = issue_new && in_q.eop && !in_q.nullify;

  always_comb begin
    new_beat = in_q;
    if (in_q.sop) begin
      new_beat.data[0] = {{(DW_BITS - SEQ_W) {1'b0}}, nts_q};
    end
    issued       = replay_beat.valid ? replay_beat : new_beat;
    issued.valid = issue_beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_pending_q <= 1'b0;
      in_tlp_q        <= 1'b0;
      sink_q          <= 1'b0;
    end else begin
      if (flush) begin
        token_pending_q <= 1'b0;
      end else if (issue_beat && issued.eop && (issued.eop_lane == lane_t'(LANES - 1))) begin
        token_pending_q <= 1'b1;
      end else if (issue_token) begin
        token_pending_q <= 1'b0;
      end

      if (sink_q) begin
        in_tlp_q <= 1'b0;
      end else if (in_pop) begin
        in_tlp_q <= !in_q.eop;
      end

      // A beat handed over before the link left DL_Active is dropped, because
      // it was charged against the old link. The formatter abandons the rest
      // of that TLP, so no later beat of it arrives and one cycle is enough.
      sink_q <= active_prev_q && !active_q && (in_valid_q || in_tlp_q);
    end
  end

  // --------------------------------------------------------------------------
  // LCRC pipeline
  // --------------------------------------------------------------------------
  logic      [PIPE_STAGES-1:0] pipe_valid_q;
  logic      [PIPE_STAGES-1:0] pipe_token_q;
  tlp_beat_t [PIPE_STAGES-1:0] pipe_beat_q;
  logic                        crc_valid;
  logic                        crc_eop;
  logic      [           31:0] crc;

  gsw_lcrc32 u_lcrc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (issue_beat),
    .sop_i     (issued.sop),
    .eop_i     (issued.eop),
    .eop_lane_i(issued.eop_lane),
    .data_i    (issued.data),
    .valid_o   (crc_valid),
    .eop_o     (crc_eop),
    .crc_o     (crc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_token_q <= '0;
    end else if (flush) begin
      pipe_valid_q <= '0;
      pipe_token_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_STAGES-2:0], issue_beat || issue_token};
      pipe_token_q <= {pipe_token_q[PIPE_STAGES-2:0], issue_token};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_beat_q <= {pipe_beat_q[PIPE_STAGES-2:0], issued};
  end

  always_comb begin
    pipe_count = '0;
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      pipe_count = pipe_count + PIPE_CNT_W'(pipe_valid_q[stage]);
    end
  end

  // --------------------------------------------------------------------------
  // LCRC placement
  // --------------------------------------------------------------------------
  logic             out_valid;
  logic             out_token;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stage valid bits stand in for the beat's own
  tlp_beat_t        out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [31:0] lcrc_dw;
  logic      [31:0] held_lcrc_q;
  logic             held_nullify_q;
  logic             spill;
  logic             framed_push;
  phy_beat_t        framed;

  assign out_valid = pipe_valid_q[PIPE_STAGES-1];
  assign out_token = pipe_token_q[PIPE_STAGES-1];
  assign out_beat = pipe_beat_q[PIPE_STAGES-1];

  // LCRC, inverted for a nullified TLP
  assign lcrc_dw = out_beat.nullify ? ~crc : crc;

  // An LCRC that does not fit after lane 7 is sent in a beat of its own
  assign spill = out_valid && !out_token && out_beat.eop
               && (out_beat.eop_lane == lane_t'(LANES - 1));

  always_comb begin
    framed           = '0;
    framed.valid     = out_valid;
    framed.tlp_start = !out_token && out_beat.sop;
    framed.data      = out_beat.data;
    if (out_token) begin
      framed.tlp_end  = 1'b1;
      framed.end_lane = '0;
      framed.nullify  = held_nullify_q;
      framed.data[0]  = held_lcrc_q;
    end else if (out_beat.eop && !spill) begin
      framed.tlp_end                      = 1'b1;
      framed.end_lane                     = out_beat.eop_lane + 1'b1;
      framed.nullify                      = out_beat.nullify;
      framed.data[out_beat.eop_lane+1'b1] = lcrc_dw;
    end
  end

  assign framed_push = out_valid && !flush;

  always_ff @(posedge clk_i) begin
    if (spill) begin
      held_lcrc_q    <= lcrc_dw;
      held_nullify_q <= out_beat.nullify;
    end
  end

  // --------------------------------------------------------------------------
  // Received Ack and Nak
  // --------------------------------------------------------------------------
  logic     [DLLP_SLOTS-1:0] ak_valid_q;
  logic     [DLLP_SLOTS-1:0] ak_nak_q;
  seq_num_t [DLLP_SLOTS-1:0] ak_seq_q;
  logic     [DLLP_SLOTS-1:0] ak_ok;
  logic                      window_wraps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ak_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        ak_valid_q[slot] <= active_q && dllp_i[slot].valid
                         && (dllp_i[slot].kind == DLLP_KIND_ACK
                             || dllp_i[slot].kind == DLLP_KIND_NAK);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      ak_nak_q[slot] <= dllp_i[slot].kind == DLLP_KIND_NAK;
      ak_seq_q[slot] <= dllp_i[slot].seq;
    end
  end

  // Window check: s lies in [ACKD_SEQ, NEXT_TRANSMIT_SEQ - 1] modulo 4096.
  // The last accepted slot of a beat wins. A partner sends its Acks and Naks
  // in order, so it is the newest, and ACKD_SEQ never moves backwards because
  // every accepted slot lies in the window.
  assign window_wraps = last_seq_q < ackd_q;

  always_comb begin
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      logic above_low;
      logic below_high;
      above_low = ak_seq_q[slot] >= ackd_q;
      below_high = ak_seq_q[slot] <= last_seq_q;

      ak_ok[slot] = ak_valid_q[slot] && (window_wraps ? (above_low || below_high)
                                                      : (above_low && below_high));
    end
  end

  logic     best_ok;
  seq_num_t best_seq;
  logic     best_moves;
  logic     best_leaves;
  logic     nak_any;
  logic     ak_error;
  logic     purge;

  // The equality tests run beside the window check, off the select path
  always_comb begin
    best_ok     = 1'b0;
    best_seq    = ackd_q;
    best_moves  = 1'b0;
    best_leaves = 1'b0;
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      if (ak_ok[slot]) begin
        best_ok     = 1'b1;
        best_seq    = ak_seq_q[slot];
        best_moves  = ak_seq_q[slot] != ackd_q;
        best_leaves = ak_seq_q[slot] != last_seq_q;
      end
    end
  end

  assign nak_any  = |(ak_ok & ak_nak_q);
  assign ak_error = |(ak_valid_q & ~ak_ok);
  assign purge    = best_ok && best_moves;
  assign ackd_d   = best_seq;

  // Events, one cycle after the check
  logic ev_purge_q;
  logic ev_ack_purge_q;
  logic ev_nak_q;
  logic ev_remaining_q;
  logic ev_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_purge_q     <= 1'b0;
      ev_ack_purge_q <= 1'b0;
      ev_nak_q       <= 1'b0;
      ev_remaining_q <= 1'b0;
      ev_error_q     <= 1'b0;
    end else if (flush) begin
      ev_purge_q     <= 1'b0;
      ev_ack_purge_q <= 1'b0;
      ev_nak_q       <= 1'b0;
      ev_remaining_q <= 1'b0;
      ev_error_q     <= 1'b0;
    end else begin
      ev_purge_q     <= purge;
      ev_ack_purge_q <= purge && !nak_any;
      ev_nak_q       <= best_ok && nak_any;
      ev_remaining_q <= best_leaves;
      ev_error_q     <= ak_error;
    end
  end

  // --------------------------------------------------------------------------
  // Replay timer and REPLAY_NUM
  // --------------------------------------------------------------------------
  logic [     TIMER_W-1:0] timer_q;
  logic                    timer_run_q;
  logic                    timer_expired_q;
  logic                    timeout;
  logic                    replay_init;
  logic                    outstanding;
  logic                    tlp_end_sent;
  logic [REPLAY_NUM_W-1:0] replay_num_q;
  logic                    rollover;

  assign outstanding = ackd_q != last_seq_q;
  assign timeout     = timer_expired_q && !ev_purge_q;
  assign replay_init = (ev_nak_q && ev_remaining_q) || timeout;
  assign rollover    = replay_init && !ev_purge_q && (replay_num_q == '1);

  // Expiry is registered, so a replay starts one cycle after the limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q         <= '0;
      timer_run_q     <= 1'b0;
      timer_expired_q <= 1'b0;
    end else if (flush || !outstanding || replay_init) begin
      timer_q         <= '0;
      timer_run_q     <= 1'b0;
      timer_expired_q <= 1'b0;
    end else if (ev_purge_q || (tlp_end_sent && !timer_run_q)) begin
      timer_q         <= '0;
      timer_run_q     <= 1'b1;
      timer_expired_q <= 1'b0;
    end else if (timer_run_q) begin
      timer_q         <= timer_q + 1'b1;
      timer_expired_q <= timer_q >= replay_limit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_num_q <= '0;
    end else if (flush) begin
      replay_num_q <= '0;
    end else if (replay_init) begin
      // A Nak that purges shows progress, so its replay counts from zero
      replay_num_q <= (ev_purge_q ? '0 : replay_num_q) + 1'b1;
    end else if (ev_ack_purge_q) begin
      replay_num_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Replay control
  // --------------------------------------------------------------------------
  logic replay_go;
  logic replay_stop;
  logic purge_busy;

  // An Ack that purges everything also ends a replay in progress
  assign replay_stop = (replay_init || (ev_ack_purge_q && !ev_remaining_q)) && replay_busy;
  assign replay_go   = active_q && replay_pending_q && !replay_busy && !purge_busy
                    && !in_tlp_q && !token_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_pending_q <= 1'b0;
    end else if (flush) begin
      replay_pending_q <= 1'b0;
    end else if (replay_init) begin
      replay_pending_q <= 1'b1;
    end else if (replay_go) begin
      replay_pending_q <= 1'b0;
    end
  end

  gsw_replay #(
    .LEN_W(LEN_W),
    .PTR_W(PTR_W)
  ) u_replay (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
    .wr_valid_i   (issue_new),
    .wr_beat_i    (new_beat),
    .wr_len_i     (in_len_q),
    .wr_seq_i     (nts_q),
    .room_o       (room),
    .purge_valid_i(ev_purge_q),
    .purge_seq_i  (ackd_q),
    .purge_busy_o (purge_busy),
    .replay_go_i  (replay_go),
    .replay_stop_i(replay_stop),
    .replay_busy_o(replay_busy),
    .replay_beat_o(replay_beat),
    .replay_pop_i (issue_replay)
  );

  // --------------------------------------------------------------------------
  // Beat queue and DLLP merge
  // --------------------------------------------------------------------------
  logic nak_sent;

  gsw_dl_tx_arb #(
    .DEPTH(OUT_DEPTH)
  ) u_arb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .link_up_i       (link_up_i),
    .flush_i         (flush),
    .start_ok_i      (start_ok_i),
    .dllp_enable_i   (dllp_enable_q),
    .push_i          (framed_push),
    .beat_i          (framed),
    .lcrc_i          (crc),
    .count_o         (out_count),
    .acknak_valid_i  (acknak_valid_i),
    .acknak_nak_i    (acknak_nak_i),
    .acknak_seq_i    (acknak_seq_i),
    .acknak_taken_o  (acknak_taken_o),
    .fc_dllp_valid_i (fc_dllp_valid_i),
    .fc_dllp_urgent_i(fc_dllp_urgent_i),
    .fc_dllp_body_i  (fc_dllp_body_i),
    .fc_dllp_taken_o (fc_dllp_taken_o),
    .phy_tx_o        (phy_tx_o),
    .phy_tx_ready_i  (phy_tx_ready_i),
    .tlp_end_sent_o  (tlp_end_sent),
    .start_waiting_o (start_waiting_o),
    .nak_sent_o      (nak_sent)
  );

  // --------------------------------------------------------------------------
  // Event outputs
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_req_o     <= 1'b0;
      replay_rollover_o <= 1'b0;
      replay_timeout_o  <= 1'b0;
      replay_o          <= 1'b0;
      dl_protocol_o     <= 1'b0;
      nak_rx_o          <= 1'b0;
      tlp_sent_o        <= 1'b0;
    end else begin
      retrain_req_o     <= rollover;
      replay_rollover_o <= rollover;
      replay_timeout_o  <= timeout;
      replay_o          <= replay_init;
      dl_protocol_o     <= ev_error_q;
      nak_rx_o          <= ev_nak_q;
      tlp_sent_o        <= new_commit;
    end
  end

  assign nak_tx_o = nak_sent;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic tl_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tl_open_q <= 1'b0;
    end else if (sink_q) begin
      tl_open_q <= 1'b0;
    end else if (tlp_i.valid && tlp_ready_o) begin
      tl_open_q <= !tlp_i.eop;
    end
  end

  `GSW_ASSERT(a_tlp_held_to_end, tl_open_q && dl_state_i == DL_ACTIVE |-> tlp_i.valid)
  `GSW_ASSERT(a_tlp_no_restart, tl_open_q && tlp_i.valid |-> !tlp_i.sop)
`endif
  `GSW_ASSERT(a_one_source, !(issue_replay && issue_new))
  `GSW_ASSERT(a_no_tlp_inactive, issue_beat |-> active_q)
  `GSW_ASSERT(a_min_tlp, issue_new && in_q.sop && in_q.eop |-> in_q.eop_lane >= lane_t'(3))
  `GSW_ASSERT(a_no_new_in_replay, issue_new && in_q.sop |-> !replay_busy && !replay_pending_q)
  `GSW_ASSERT(a_crc_aligned, active_q && $past(active_q) && $past(active_q, 2)
                             |-> crc_valid == (out_valid && !out_token))
  `GSW_ASSERT(a_crc_eop_aligned, crc_valid && out_valid |-> crc_eop == out_beat.eop)
  `GSW_ASSERT(a_unacked_limit, (last_seq_q - ackd_q) < seq_num_t'(SEQ_RANGE / 2))
  `GSW_ASSERT_KNOWN(a_tlp_valid_known, tlp_i.valid)
  `GSW_ASSERT_KNOWN(a_acknak_valid_known, acknak_valid_i)
  `GSW_ASSERT_KNOWN(a_fc_valid_known, fc_dllp_valid_i)

endmodule

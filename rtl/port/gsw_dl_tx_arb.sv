// ============================================================================
// gsw_dl_tx_arb.sv : transmit beat queue and DLLP slot merge
// ============================================================================

`include "gsw_assert.svh"

module gsw_dl_tx_arb
  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic link_up_i,
  input logic flush_i,
  input logic start_ok_i,
  input logic dllp_enable_i,

  // Framed TLP beats, LCRC in place, and the running LCRC after each beat
  input  logic                  push_i,
  input  phy_beat_t             beat_i,
  input  dword_t                lcrc_i,
  output logic      [CNT_W-1:0] count_o,

  // DLLP requests
  input  logic     acknak_valid_i,
  input  logic     acknak_nak_i,
  input  seq_num_t acknak_seq_i,
  output logic     acknak_taken_o,
  input  logic     fc_dllp_valid_i,
  input  logic     fc_dllp_urgent_i,
  input  dword_t   fc_dllp_body_i,
  output logic     fc_dllp_taken_o,

  // PHY
  output phy_beat_t phy_tx_o,
  input  logic      phy_tx_ready_i,

  // Events
  output logic tlp_end_sent_o,
  output logic start_waiting_o,
  output logic nak_sent_o
);

  localparam int unsigned SLOT_W = $clog2(DLLP_SLOTS + 1);

  typedef struct packed {
    phy_beat_t beat;
    dword_t    lcrc;
  } queued_t;

  // --------------------------------------------------------------------------
  // Beat queue
  // --------------------------------------------------------------------------
  queued_t   tail_entry;
  queued_t   head_entry;
  phy_beat_t head;
  logic      head_empty;
  logic      head_pop;
  logic      fifo_full;

  assign tail_entry = '{beat: beat_i, lcrc: lcrc_i};

  gsw_fifo #(
    .DEPTH(DEPTH),
    .T    (queued_t)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .push_i (push_i),
    .data_i (tail_entry),
    .full_o (fifo_full),
    .pop_i  (head_pop),
    .data_o (head_entry),
    .empty_o(head_empty),
    .count_o(count_o)
  );

  assign head = head_entry.beat;

  // --------------------------------------------------------------------------
  // Slot planning
  // --------------------------------------------------------------------------
  logic                   head_valid;
  logic                   acknak_ok;
  logic                   fc_ok;
  logic                   fc_urgent_ok;
  logic      [SLOT_W-1:0] head_first_free;
  logic      [SLOT_W-1:0] head_room;
  logic      [SLOT_W-1:0] urgent_count;
  logic                   preempt;
  logic                   use_head;
  logic                   terminate;
  logic      [SLOT_W-1:0] slot_base;
  logic      [SLOT_W-1:0] fc_slot;
  logic                   acknak_place;
  logic                   fc_place;
  logic                   stream_open_q;
  logic                   load;
  logic                   link_low_q;
  logic                   withdraw;
  dword_t                 sent_lcrc_q;
  phy_beat_t              next_beat;
  phy_beat_t              out_q;

  // Nothing is loaded while LinkUp is low. A beat that the PHY has not taken
  // by the second cycle of LinkUp low is withdrawn, so no beat of the old link
  // is still offered when LinkUp rises again. A TLP cut off this way gets no
  // nullified end, because the PHY drops what it takes while LinkUp is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_low_q <= 1'b0;
    end else begin
      link_low_q <= !link_up_i;
    end
  end

  assign withdraw = !link_up_i && link_low_q;

  assign head_valid   = link_up_i && !head_empty && !flush_i;
  assign acknak_ok    = link_up_i && acknak_valid_i && dllp_enable_i;
  assign fc_ok        = link_up_i && fc_dllp_valid_i && dllp_enable_i;
  assign fc_urgent_ok = fc_ok && fc_dllp_urgent_i;
  assign urgent_count = SLOT_W'(acknak_ok) + SLOT_W'(fc_urgent_ok);
  assign terminate    = link_up_i && flush_i && stream_open_q;

  // Only the last beat of a TLP has slots, those wholly after its end lane
  always_comb begin
    head_first_free = SLOT_W'(DLLP_SLOTS);
    if (head.tlp_end) begin
      head_first_free = SLOT_W'(head.end_lane[LANE_W-1:1]) + 1'b1;
    end
  end

  assign head_room = SLOT_W'(DLLP_SLOTS) - head_first_free;

  // Nak, Ack and urgent UpdateFC go ahead of a TLP that has not started
  assign preempt  = head_valid && head.tlp_start && (urgent_count != '0)
                 && (!head.tlp_end || (head_room < urgent_count));
  assign use_head = head_valid && !preempt && (start_ok_i || !head.tlp_start);

  assign slot_base = use_head ? head_first_free : '0;
  assign acknak_place = !terminate && acknak_ok && (slot_base < SLOT_W'(DLLP_SLOTS));
  assign fc_slot = slot_base + SLOT_W'(acknak_place);
  assign fc_place = !terminate && fc_ok && (fc_slot < SLOT_W'(DLLP_SLOTS));

  // --------------------------------------------------------------------------
  // Beat assembly
  // --------------------------------------------------------------------------
  logic [1:0][DW_BITS-1:0] acknak_lanes;
  logic [1:0][DW_BITS-1:0] fc_lanes;

  assign acknak_lanes = dllp_slot(dllp_ack_body(acknak_nak_i, acknak_seq_i));
  assign fc_lanes     = dllp_slot(fc_dllp_body_i);

  always_comb begin
    next_beat = '0;
    if (terminate) begin
      // A TLP cut by a hold is closed as nullified, over the beats already loaded
      next_beat.valid    = 1'b1;
      next_beat.tlp_end  = 1'b1;
      next_beat.nullify  = 1'b1;
      next_beat.end_lane = '0;
      next_beat.data[0]  = ~sent_lcrc_q;
    end else begin
      if (use_head) begin
        next_beat            = head;
        next_beat.dllp_valid = '0;
      end
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (acknak_place && (slot_base == SLOT_W'(slot))) begin
          next_beat.dllp_valid[slot] = 1'b1;
          next_beat.data[2*slot]     = acknak_lanes[0];
          next_beat.data[2*slot+1]   = acknak_lanes[1];
        end else if (fc_place && (fc_slot == SLOT_W'(slot))) begin
          next_beat.dllp_valid[slot] = 1'b1;
          next_beat.data[2*slot]     = fc_lanes[0];
          next_beat.data[2*slot+1]   = fc_lanes[1];
        end
      end
      next_beat.valid = use_head || acknak_place || fc_place;
    end
  end

  // --------------------------------------------------------------------------
  // PHY register
  // --------------------------------------------------------------------------
  assign load            = !out_q.valid || phy_tx_ready_i || withdraw;
  assign head_pop        = load && use_head;
  assign acknak_taken_o  = load && acknak_place;
  assign fc_dllp_taken_o = load && fc_place;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      stream_open_q <= 1'b0;
      nak_sent_o    <= 1'b0;
    end else begin
      nak_sent_o <= load && acknak_place && acknak_nak_i;
      if (load) begin
        out_q <= next_beat;
      end
      if (!link_up_i) begin
        stream_open_q <= 1'b0;
      end else if (load && next_beat.valid && next_beat.tlp_end) begin
        stream_open_q <= 1'b0;
      end else if (load && next_beat.valid && next_beat.tlp_start) begin
        stream_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      sent_lcrc_q <= head_entry.lcrc;
    end
  end

  assign phy_tx_o       = out_q;
  assign tlp_end_sent_o = out_q.valid && phy_tx_ready_i && out_q.tlp_end && !out_q.nullify;

  // A TLP start that the PHY has not taken yet
  assign start_waiting_o = out_q.valid && out_q.tlp_start && !phy_tx_ready_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic phy_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_open_q <= 1'b0;
    end else if (!link_up_i) begin
      phy_open_q <= 1'b0;
    end else if (phy_tx_o.valid && phy_tx_ready_i) begin
      if (phy_tx_o.tlp_end) begin
        phy_open_q <= 1'b0;
      end else if (phy_tx_o.tlp_start) begin
        phy_open_q <= 1'b1;
      end
    end
  end

  `GSW_ASSERT(a_tlp_contiguous, phy_open_q |-> phy_tx_o.valid)
  `GSW_ASSERT(a_beat_held, phy_tx_o.valid && !phy_tx_ready_i && !withdraw |=> $stable(phy_tx_o))
  `GSW_ASSERT(a_withdrawn_on_link_down, withdraw |=> !phy_tx_o.valid)
  `GSW_COVER(c_beat_withdrawn, withdraw && phy_tx_o.valid)
  `GSW_ASSERT(a_start_only_at_boundary, phy_open_q |-> !phy_tx_o.tlp_start)

  logic                  slots_used;
  logic [DLLP_SLOTS-1:0] slots_below_end;

  assign slots_used      = phy_tx_o.valid && (phy_tx_o.dllp_valid != '0);
  assign slots_below_end = (DLLP_SLOTS'(2) << phy_tx_o.end_lane[LANE_W-1:1]) - 1'b1;

  `GSW_ASSERT(a_slots_outside_tlp,
              slots_used |-> phy_tx_o.tlp_end || !(phy_open_q || phy_tx_o.tlp_start))
  `GSW_ASSERT(a_slots_after_end,
              slots_used && phy_tx_o.tlp_end |-> (phy_tx_o.dllp_valid & slots_below_end) == '0)
`endif
  `GSW_ASSERT(a_no_push_when_full, !(push_i && fifo_full))
  `GSW_ASSERT_KNOWN(a_phy_valid_known, phy_tx_o.valid)

endmodule

// ============================================================================
// gsw_tl_tx.sv : egress formatter towards the transmit DLL
// ============================================================================

`include "gsw_assert.svh"

module gsw_tl_tx
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_cfg_pkg::TLP_BYTES_W;
  import gsw_cfg_pkg::tlp_bytes_t;
#(
  parameter int unsigned FIFO_DEPTH  = 8,
  parameter int unsigned START_BEATS = 4
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  dl_state_e  dl_state_i,

  // Core
  input  egr_xfer_t  egr_xfer_i,
  output logic       egr_ready_o,
  output egr_done_t  egr_done_o,

  // Transmit data link layer
  output tlp_beat_t  tlp_o,
  input  logic       tlp_ready_i,

  // Counts
  output tlp_bytes_t sent_bytes_o
);

  localparam int unsigned CNT_W      = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CELL_IDX_W = 5;
  localparam int unsigned POS_W      = 8;
  localparam int unsigned BEAT_IDX_W = TLP_BYTES_W - 2 - LANE_W;

  typedef logic [CELL_IDX_W-1:0] cell_idx_t;
  typedef logic [POS_W-1:0]      wire_pos_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;

  // ==========================================================================
  // Realignment, one beat per accepted cell plus a closing beat
  // ==========================================================================
  logic       active_q;
  entry_dws_t dws_q;
  logic       four_dw_q;
  cell_idx_t  cells_q;
  cell_idx_t  cell_idx_q;
  wire_pos_t  last_pos_q;
  beat_data_t prev_cell_q;
  logic       digest_on_q;
  dword_t     digest_q;
  tlp_beat_t  extra_q;

  logic       xfer_take;
  logic       hdr_take;
  logic       cell_take;
  tlp_beat_t  push_beat;
  logic       push;
  tlp_beat_t  extra_d;

  assign xfer_take = egr_xfer_i.valid && egr_ready_o;
  assign hdr_take  = xfer_take && egr_xfer_i.hdr;
  assign cell_take = xfer_take && !egr_xfer_i.hdr;

  // Payload DW k sits at wire position hdr + 1 + k, behind the empty sequence lane
  function automatic beat_data_t place_payload(input beat_data_t earlier, input beat_data_t later,
                                               input logic four_dw);
    logic [2*LANES-1:0][DW_BITS-1:0] joined;
    joined[LANES-1:0]       = earlier;
    joined[2*LANES-1:LANES] = later;
    joined = four_dw ? joined >> (3 * DW_BITS) : joined >> (4 * DW_BITS);
    return joined[LANES-1:0];
  endfunction

  function automatic beat_data_t place_header(input entry_dws_t dws, input beat_data_t first_cell,
                                              input logic four_dw, input logic use_cell);
    beat_data_t placed;
    if (use_cell) begin
      placed = place_payload('0, first_cell, four_dw);
    end else begin
      placed = '0;
      placed[ENTRY_DWS:1] = dws;
    end
    placed[0] = '0;
    for (int unsigned lane = 1; lane <= 4; lane++) begin
      if (lane <= 3 || four_dw) begin
        placed[lane] = dws[lane-1];
      end
    end
    return placed;
  endfunction

  // Only Fmt and TD of the first header DW steer the formatter
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_dw0_t  xfer_dw0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      xfer_four_dw;
  logic      extra_dw;
  logic      digest_after;
  lane_t     header_last_lane;
  wire_pos_t cell_last_pos;
  cell_idx_t xfer_cells;
  logic      early_end;

  always_comb begin
    xfer_dw0         = hdr_dw0_t'(egr_xfer_i.desc.dws[0]);
    xfer_four_dw     = fmt_is_4dw(xfer_dw0.fmt);
    extra_dw         = egr_xfer_i.desc.inline_data
                    || (egr_xfer_i.desc.pay_dw == '0 && xfer_dw0.td);
    digest_after     = xfer_dw0.td && egr_xfer_i.desc.pay_dw != '0 && !egr_xfer_i.desc.inline_data;
    cell_last_pos    = wire_pos_t'(xfer_four_dw ? 4 : 3) + wire_pos_t'(egr_xfer_i.desc.pay_dw)
                     + wire_pos_t'(digest_after);
    header_last_lane = lane_t'(xfer_four_dw ? 4 : 3) + lane_t'(extra_dw);
    xfer_cells       = cell_idx_t'((9'(egr_xfer_i.desc.pay_dw) + 9'd7) >> 3);
    early_end        = cell_idx_q != cells_q - 1'b1;
  end

  always_comb begin
    push_beat = '0;
    push      = 1'b0;
    extra_d   = '0;

    if (extra_q.valid) begin
      push      = 1'b1;
      push_beat = extra_q;
    end else if (hdr_take && egr_xfer_i.last) begin
      // Header-only TLP, with its inline DW or digest in the lane after the header
      push               = 1'b1;
      push_beat.valid    = 1'b1;
      push_beat.sop      = 1'b1;
      push_beat.eop      = 1'b1;
      push_beat.eop_lane = header_last_lane;
      push_beat.nullify  = egr_xfer_i.nullify;
      push_beat.data     = place_header(egr_xfer_i.desc.dws, '0, xfer_four_dw, 1'b0);
    end else if (cell_take) begin
      push            = 1'b1;
      push_beat.valid = 1'b1;
      push_beat.sop   = cell_idx_q == '0;
      if (cell_idx_q == '0) begin
        push_beat.data = place_header(dws_q, egr_xfer_i.data, four_dw_q, 1'b1);
      end else begin
        push_beat.data = place_payload(prev_cell_q, egr_xfer_i.data, four_dw_q);
      end
      if (egr_xfer_i.last) begin
        if (early_end) begin
          push_beat.eop      = 1'b1;
          push_beat.eop_lane = lane_t'(LANES - 1);
          push_beat.nullify  = 1'b1;
        end else if (last_pos_q[POS_W-1:LANE_W] == (POS_W - LANE_W)'(cell_idx_q)) begin
          push_beat.eop      = 1'b1;
          push_beat.eop_lane = last_pos_q[LANE_W-1:0];
          push_beat.nullify  = egr_xfer_i.nullify;
          if (digest_on_q) begin
            push_beat.data[last_pos_q[LANE_W-1:0]] = digest_q;
          end
        end else begin
          extra_d.valid    = 1'b1;
          extra_d.eop      = 1'b1;
          extra_d.eop_lane = last_pos_q[LANE_W-1:0];
          extra_d.nullify  = egr_xfer_i.nullify;
          extra_d.data     = place_payload(egr_xfer_i.data, '0, four_dw_q);
          if (digest_on_q) begin
            extra_d.data[last_pos_q[LANE_W-1:0]] = digest_q;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      dws_q       <= '0;
      four_dw_q   <= 1'b0;
      cells_q     <= '0;
      cell_idx_q  <= '0;
      last_pos_q  <= '0;
      prev_cell_q <= '0;
      digest_on_q <= 1'b0;
      digest_q    <= '0;
      extra_q     <= '0;
    end else begin
      extra_q <= extra_d;
      if (hdr_take) begin
        active_q    <= !egr_xfer_i.last;
        dws_q       <= egr_xfer_i.desc.dws;
        four_dw_q   <= xfer_four_dw;
        cells_q     <= xfer_cells;
        cell_idx_q  <= '0;
        last_pos_q  <= cell_last_pos;
        digest_on_q <= digest_after;
        digest_q    <= egr_xfer_i.desc.dws[xfer_four_dw ? 4 : 3];
      end else if (cell_take) begin
        active_q    <= !egr_xfer_i.last;
        cell_idx_q  <= cell_idx_q + 1'b1;
        prev_cell_q <= egr_xfer_i.data;
      end
    end
  end

  // ==========================================================================
  // Beat FIFO
  // ==========================================================================
  tlp_beat_t        head;
  logic             fifo_empty;
  logic             fifo_full;
  logic [CNT_W-1:0] fifo_count;
  logic             pop;
  logic [CNT_W-1:0] count_next;
  logic [CNT_W-1:0] ends_q;
  logic             ready_q;

  gsw_fifo #(
    .DEPTH(FIFO_DEPTH),
    .T    (tlp_beat_t)
  ) u_beat_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (push),
    .data_i (push_beat),
    .full_o (fifo_full),
    .pop_i  (pop),
    .data_o (head),
    .empty_o(fifo_empty),
    .count_o(fifo_count)
  );

  // Room for the next transfer and a closing beat behind it
  assign count_next = fifo_count + CNT_W'(push) - CNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      ends_q  <= '0;
    end else begin
      ready_q <= !extra_d.valid && count_next <= CNT_W'(FIFO_DEPTH - 2);
      ends_q  <= ends_q + CNT_W'(push && push_beat.eop) - CNT_W'(pop && head.eop);
    end
  end

  assign egr_ready_o = ready_q;

  // ==========================================================================
  // Output to the DLL
  // ==========================================================================
  tlp_beat_t out_q;
  logic      cut_q;
  logic      open_q;
  logic      drain_q;
  logic      link_active;
  logic      accept;
  logic      out_free;
  logic      can_start;

  tlp_beat_t out_d;
  logic      cut_d;
  logic      cut_now;
  logic      open_d;
  logic      drain_d;
  logic      done_valid;
  logic      done_nullified;
  logic      sent_valid;
  logic      sent_sop;
  logic      sent_eop;
  lane_t     sent_lane;
  logic      sent_nullify;

  assign link_active = dl_state_i == DL_ACTIVE;
  assign accept      = out_q.valid && tlp_ready_i && link_active;
  assign out_free    = !out_q.valid || accept;

  // Beats and ends pushed this cycle count towards the start, to save a cycle
  assign can_start   = !fifo_empty
                    && (ends_q != '0 || (push && push_beat.eop)
                        || fifo_count + CNT_W'(push) >= CNT_W'(START_BEATS));

  always_comb begin
    out_d          = out_q;
    cut_d          = cut_q;
    cut_now        = 1'b0;
    open_d         = open_q;
    drain_d        = drain_q;
    pop            = 1'b0;
    done_valid     = 1'b0;
    done_nullified = 1'b0;
    sent_valid     = 1'b0;
    sent_sop       = 1'b0;
    sent_eop       = 1'b0;
    sent_lane      = '0;
    sent_nullify   = 1'b0;

    if (!link_active) begin
      // The DLL takes nothing while the link is down, so queued beats are
      // dropped one a cycle and each TLP is reported as nullified.
      out_d = '0;
      cut_d = 1'b0;
      if (out_q.valid) begin
        done_valid     = !cut_q;
        done_nullified = 1'b1;
        drain_d        = drain_q || !out_q.eop;
        open_d         = 1'b0;
      end else if (!fifo_empty) begin
        pop = 1'b1;
        if (drain_q) begin
          drain_d = !head.eop;
        end else begin
          done_valid     = 1'b1;
          done_nullified = 1'b1;
          drain_d        = !head.eop;
        end
      end
    end else begin
      if (accept) begin
        sent_valid   = 1'b1;
        sent_sop     = out_q.sop;
        sent_eop     = out_q.eop;
        sent_lane    = out_q.eop_lane;
        sent_nullify = out_q.nullify;
        if (out_q.eop) begin
          done_valid     = !cut_q;
          done_nullified = out_q.nullify;
        end
      end

      // Remaining beats of a TLP that was cut short
      if (drain_q && !fifo_empty) begin
        pop     = 1'b1;
        drain_d = !head.eop;
      end

      if (out_free) begin
        out_d = '0;
        cut_d = 1'b0;
        if (open_q) begin
          if (!fifo_empty) begin
            pop    = 1'b1;
            out_d  = head;
            open_d = !head.eop;
          end else begin
            // A TLP that runs dry ends at once, nullified, and the rest of it
            // is dropped as it arrives. Its completion goes out now rather
            // than when the DLL takes the cut beat, so the core learns of the
            // cut before it hands over a later TLP.
            out_d.valid    = 1'b1;
            out_d.eop      = 1'b1;
            out_d.eop_lane = lane_t'(LANES - 1);
            out_d.nullify  = 1'b1;
            cut_d          = 1'b1;
            cut_now        = 1'b1;
            open_d         = 1'b0;
            drain_d        = 1'b1;
            done_valid     = 1'b1;
            done_nullified = 1'b1;
          end
        end else if (!drain_q && can_start) begin
          pop    = 1'b1;
          out_d  = head;
          open_d = !head.eop;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      cut_q   <= 1'b0;
      open_q  <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      out_q   <= out_d;
      cut_q   <= cut_d;
      open_q  <= open_d;
      drain_q <= drain_d;
    end
  end

  // The DLL sees a beat only while the link is active, in step with accept
  always_comb begin
    tlp_o       = out_q;
    tlp_o.valid = out_q.valid && link_active;
  end

  // ==========================================================================
  // Completion and counts
  // ==========================================================================
  egr_done_t  done_q;
  beat_idx_t  beat_idx_q;
  logic       close_q;
  tlp_bytes_t close_bytes_q;
  tlp_bytes_t sent_bytes_q;

  // The bytes of a closed TLP are held from the second cycle after the DLL
  // takes its last beat until the second cycle after it takes the last beat
  // of the next TLP. The DLL commits a TLP at least one cycle after taking
  // its last beat, flags it for TLP_TX in the next cycle and takes no other
  // beat before the commit or the drop, so the bytes held in the cycle of
  // that flag are those of the flagged TLP. A nullified TLP holds zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= '0;
      beat_idx_q    <= '0;
      close_q       <= 1'b0;
      close_bytes_q <= '0;
      sent_bytes_q  <= '0;
    end else begin
      done_q.valid     <= done_valid;
      done_q.nullified <= done_nullified;

      // Content DWs, lane 1 of the first beat to the end lane
      if (!link_active) begin
        beat_idx_q <= '0;
      end else if (sent_valid) begin
        beat_idx_q <= sent_eop ? '0 : beat_idx_q + 1'b1;
      end
      close_q <= sent_valid && sent_eop;
      if (sent_valid && sent_eop) begin
        close_bytes_q <= sent_nullify ? '0 : {beat_idx_q, sent_lane, 2'b00};
      end

      if (close_q) begin
        sent_bytes_q <= close_bytes_q;
      end
    end
  end

  assign egr_done_o   = done_q;
  assign sent_bytes_o = sent_bytes_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(tx_xfer_hdr_when_idle, egr_xfer_i.valid && egr_ready_o |-> egr_xfer_i.hdr == !active_q)
  `GSW_ASSERT(tx_cells_bounded, cell_take |-> cell_idx_q < cells_q)
  `GSW_ASSERT(tx_header_only_last, hdr_take |-> egr_xfer_i.last == (xfer_cells == '0
                                                                     || egr_xfer_i.desc.inline_data))
  `GSW_ASSERT(tx_no_xfer_with_closing, extra_q.valid |-> !xfer_take)
  `GSW_ASSERT(tx_fifo_room, push |-> !fifo_full)
  `GSW_ASSERT(tx_valid_held, out_q.valid && !tlp_ready_i && link_active |=> $stable(out_q))
  `GSW_ASSERT(tx_contiguous, accept && !out_q.eop |=> out_q.valid || !link_active)
  `GSW_ASSERT(tx_nullify_at_end, out_q.valid && out_q.nullify |-> out_q.eop)
  `GSW_ASSERT(tx_cut_is_closing_beat, cut_q |-> out_q.valid && out_q.eop && out_q.nullify)
  `GSW_ASSERT(tx_cut_alone, !(cut_now && accept && out_q.eop))
  `GSW_ASSERT(tx_first_beat_index, sent_valid && sent_sop |-> beat_idx_q == '0)
  `GSW_ASSERT(tx_beat_index_bounded, sent_valid && !sent_eop |-> beat_idx_q != '1)
  `GSW_ASSERT_KNOWN(tx_ready_known, egr_ready_o)
  `GSW_ASSERT_KNOWN(tx_valid_known, tlp_o.valid)
  `GSW_COVER(tx_ran_dry, out_free && open_q && fifo_empty && link_active)
  `GSW_COVER(tx_closing_beat, extra_q.valid)
  `GSW_COVER(tx_nullified_close_taken, sent_valid && sent_eop && sent_nullify && !cut_q)
  `GSW_COVER(tx_cut_close_taken, sent_valid && cut_q)
  `GSW_COVER(tx_open_send_dropped, !link_active && beat_idx_q != '0)

`ifndef SYNTHESIS
  // Content DWs beat by beat, against the count taken at the end
  logic [15:0] seen_dws_q;
  logic [15:0] beat_dws;
  logic [15:0] total_dws;

  always_comb begin
    logic [3:0] lane_end;
    logic [3:0] lane_first;
    lane_end   = sent_eop ? 4'(sent_lane) + 4'd1 : 4'd8;
    lane_first = sent_sop ? 4'd1 : 4'd0;
    beat_dws   = 16'(lane_end - lane_first);
    total_dws  = (sent_sop ? '0 : seen_dws_q) + beat_dws;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_dws_q <= '0;
    end else if (!link_active) begin
      seen_dws_q <= '0;
    end else if (sent_valid) begin
      seen_dws_q <= sent_eop ? '0 : total_dws;
    end
  end

  `GSW_ASSERT(tx_content_counted, sent_valid && sent_eop && !sent_nullify
                                  |=> 16'(close_bytes_q) == $past(total_dws) << 2)
`endif

endmodule

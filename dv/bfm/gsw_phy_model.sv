// ============================================================================
// gsw_phy_model.sv : x4 Gen4 PHY pacing, LinkUp and fault injection
// ============================================================================

module gsw_phy_model
  import gsw_pkg::*;
  import gsw_tb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic       clk_i,
  input  logic       rst_ni,

  // Switch side
  output phy_beat_t  phy_rx_o,
  output logic       link_up_o,
  input  phy_beat_t  phy_tx_i,
  output logic       phy_tx_ready_o,
  input  logic       retrain_req_i,
  input  logic       link_disable_i,

  // Partner side
  output logic       partner_link_up_o,
  output logic       partner_take_o,
  input  phy_beat_t  partner_beat_i,
  output phy_beat_t  partner_beat_o,
  output logic [4:0] partner_inject_o
);

  gsw_phy_ctl  ctl;

  int unsigned rx_accum;
  int unsigned tx_accum;
  int unsigned up_timer;
  bit          up;
  bit          was_up;
  int unsigned low_run;
  int unsigned disable_timer;
  bit          disable_wait;
  bit          forward_q;
  bit          retrain_q;

  bit          rx_in_tlp;
  bit          rx_corrupt;
  bit          rx_null;
  bit          tx_in_tlp;
  bit          tx_corrupt;
  bit          tx_stalled_q;
  bit          reset_seen;
  phy_beat_t   tx_stalled_beat;

  // Ready held across a link-down
  typedef enum int {
    HOLD_IDLE,
    HOLD_DOWN,
    HOLD_UP,
    HOLD_WATCH
  } hold_phase_e;

  hold_phase_e hold_phase;
  int unsigned hold_timer;
  phy_beat_t   held_beat;
  bit          old_start_seen;
  int unsigned tx_gap_left;

  // --------------------------------------------------------------------------
  // Fault injection helpers
  // --------------------------------------------------------------------------
  function automatic bit pick_tlp(inout int unsigned pending, input int unsigned per_mille);
    if (pending != 0) begin
      pending--;
      return 1'b1;
    end
    return per_mille != 0 && $urandom_range(999) < per_mille;
  endfunction

  // Corrupt the CRC lane of the first DLLP in the beat; returns the slot mask
  function automatic logic [3:0] spoil_dllp(inout phy_beat_t beat, inout int unsigned pending);
    if (pending == 0 || beat.dllp_valid == '0) return '0;
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      if (beat.dllp_valid[slot]) begin
        beat.data[2*slot+1] ^= 32'h0000_0001;
        pending--;
        return 4'(1 << slot);
      end
    end
    return '0;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  // Idle until the first reset, so that a random start of the switch meets
  // quiet links
  initial begin
    phy_rx_o          = '0;
    link_up_o         = 1'b0;
    phy_tx_ready_o    = 1'b0;
    partner_link_up_o = 1'b0;
    partner_take_o    = 1'b0;
    partner_beat_o    = '0;
    partner_inject_o  = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    phy_beat_t  beat;
    logic [4:0] flags;
    logic [3:0] spoiled;
    bit         moved;
    bit         fire;

    ctl = phys[PORT];
    if (!rst_ni) begin
      if (phy_tx_i.valid === 1'b1) begin
        tb_error($sformatf("port %0d: transmit beat valid in reset", PORT));
      end
      up                = 1'b0;
      up_timer          = (ctl != null) ? ctl.up_delay : 24;
      rx_accum          = (ctl != null) ? ctl.rate_phase : 0;
      tx_accum          = (ctl != null) ? ctl.rate_phase : 0;
      rx_in_tlp         = 1'b0;
      tx_in_tlp         = 1'b0;
      tx_stalled_q      = 1'b0;
      retrain_q         = 1'b0;
      low_run           = 0;
      disable_timer     = 0;
      hold_phase        = HOLD_IDLE;
      tx_gap_left       = 0;
      link_up_o         <= 1'b0;
      partner_link_up_o <= 1'b0;
      phy_rx_o          <= '0;
      phy_tx_ready_o    <= 1'b0;
      partner_take_o    <= 1'b0;
      forward_q         <= 1'b0;
      partner_beat_o    <= '0;
      partner_inject_o  <= '0;
      if (ctl != null) begin
        ctl.link_up   = 1'b0;
        ctl.hold_busy = 1'b0;
      end
      reset_seen = 1'b1;
    end else if (ctl != null && reset_seen) begin

      // LinkUp, and how long the switch has seen it low
      was_up  = up;
      low_run = was_up ? 0 : low_run + 1;
      disable_wait = link_disable_i === 1'b1 && up && disable_timer < ctl.disable_lag;
      if (link_disable_i !== 1'b1) disable_timer = 0;
      else if (disable_wait) disable_timer++;
      if ((link_disable_i === 1'b1 && !disable_wait) || ctl.hold_down || ctl.down_cycles != 0) begin
        if (ctl.down_cycles != 0) ctl.down_cycles--;
        if (up) ctl.link_drops++;
        up       = 1'b0;
        up_timer = ctl.up_delay;
      end else if (!up) begin
        if (up_timer != 0) up_timer--;
        else up = 1'b1;
      end
      link_up_o         <= up;
      partner_link_up_o <= up;
      ctl.link_up       = up;

      if (retrain_req_i === 1'b1 && !retrain_q) ctl.retrain_requests++;
      retrain_q = (retrain_req_i === 1'b1);

      // Partner to switch: the partner builds a beat on take, sent next cycle
      rx_accum += ctl.rate_num;
      fire = (rx_accum >= ctl.rate_den);
      if (fire) rx_accum -= ctl.rate_den;
      partner_take_o <= fire && up;
      forward_q      <= partner_take_o && up;

      beat = '0;
      if (forward_q && up && partner_beat_i.valid) begin
        beat = partner_beat_i;
        ctl.rx_beats++;

        // A DLLP slot marked on the lanes of a TLP beat that is not its last
        if ((beat.tlp_start || rx_in_tlp) && !beat.tlp_end && ctl.rx_clash != 0) begin
          beat.dllp_valid[3] = 1'b1;
          ctl.rx_clash--;
          ctl.injected_rx_clash++;
        end
        if (beat.tlp_start) begin
          rx_in_tlp  = 1'b1;
          rx_corrupt = ctl.picked(1'b0, ctl.rx_tlps) ||
                       pick_tlp(ctl.rx_bad_lcrc, ctl.rx_lcrc_per_mille);
          ctl.rx_tlps++;
          rx_null    = !rx_corrupt && pick_tlp(ctl.rx_nullify, 0);
        end
        if (beat.tlp_end && rx_in_tlp) begin
          if (rx_corrupt) begin
            beat.data[beat.end_lane] ^= 32'h8000_0000;
            ctl.injected_rx_lcrc++;
          end else if (rx_null && !beat.nullify) begin
            beat.nullify             = 1'b1;
            beat.data[beat.end_lane] = ~beat.data[beat.end_lane];
            ctl.injected_rx_nullify++;
          end
          rx_in_tlp = 1'b0;
        end
        if (spoil_dllp(beat, ctl.rx_bad_dllp) != '0) ctl.injected_rx_dllp++;
      end else if (forward_q && up && !rx_in_tlp && ctl.rx_framing != 0) begin
        // A TLP end with no TLP started, in a free beat slot
        beat.valid    = 1'b1;
        beat.tlp_end  = 1'b1;
        beat.end_lane = 3'd3;
        ctl.rx_framing--;
        ctl.injected_rx_framing++;
      end else if (forward_q && up && !rx_in_tlp && ctl.rx_nested != 0) begin
        // A TLP start that never ends, so the partner's next TLP starts inside it
        beat.valid     = 1'b1;
        beat.tlp_start = 1'b1;
        ctl.rx_nested--;
        ctl.injected_rx_nested++;
      end
      if (!up) rx_in_tlp = 1'b0;
      phy_rx_o <= beat;

      // Switch to partner
      if ($isunknown(phy_tx_i.valid)) begin
        tb_error($sformatf("port %0d: transmit valid unknown", PORT));
      end
      if (tx_in_tlp && phy_tx_i.valid !== 1'b1) begin
        tb_error($sformatf("port %0d: transmit TLP not valid before its end", PORT));
      end
      // A beat offered while the switch saw LinkUp low may be withdrawn, and
      // none is offered from the fourth cycle of LinkUp low
      if (low_run > 3 && phy_tx_i.valid === 1'b1) begin
        tb_error($sformatf("port %0d: transmit beat offered in cycle %0d of LinkUp low", PORT,
                           low_run));
      end
      if (tx_stalled_q && !was_up && phy_tx_i.valid !== 1'b1) ctl.tx_withdrawn++;
      if (ctl.check_tx_stable && tx_stalled_q && link_up_o === 1'b1 &&
          phy_tx_i !== tx_stalled_beat) begin
        tb_error($sformatf("port %0d: transmit beat changed while not ready", PORT));
      end

      // The sequence DW and the first header DWs name the held TLP, which is
      // never offered again once LinkUp is high
      if ((hold_phase == HOLD_UP || hold_phase == HOLD_WATCH) && was_up && !old_start_seen &&
          phy_tx_i.valid === 1'b1 && phy_tx_i.tlp_start === 1'b1 &&
          phy_tx_i.data[3:0] === held_beat.data[3:0]) begin
        old_start_seen = 1'b1;
        ctl.old_starts_offered++;
        tb_error($sformatf("port %0d: TLP start offered before LinkUp fell offered again after it rose",
                           PORT));
      end

      moved = phy_tx_ready_o && phy_tx_i.valid === 1'b1;
      if (phy_tx_ready_o) begin
        ctl.tx_offered++;
        if (moved && (phy_tx_i.tlp_start || tx_in_tlp)) ctl.tx_tlp_beats++;
      end
      tx_stalled_q    = phy_tx_i.valid === 1'b1 && !phy_tx_ready_o;
      tx_stalled_beat = phy_tx_i;

      beat  = '0;
      flags = '0;
      if (moved) begin
        beat = phy_tx_i;
        ctl.tx_moved++;
        if ($isunknown({beat.tlp_start, beat.tlp_end, beat.end_lane, beat.nullify,
                        beat.dllp_valid})) begin
          tb_error($sformatf("port %0d: transmit beat has unknown framing", PORT));
        end
        if (beat.tlp_start && ctl.tx_gap_arm) begin
          ctl.tx_gap_arm = 1'b0;
          tx_gap_left    = ctl.tx_gap_cycles;
        end
        if (beat.tlp_start) begin
          tx_corrupt = ctl.picked(1'b1, ctl.tx_tlps) ||
                       pick_tlp(ctl.tx_bad_lcrc, ctl.tx_lcrc_per_mille);
          ctl.tx_tlps++;
          tx_in_tlp  = !beat.tlp_end;
          if (tx_corrupt && beat.tlp_end) begin
            beat.data[beat.end_lane] ^= 32'h8000_0000;
            ctl.injected_tx_lcrc++;
            flags[0] = 1'b1;
          end
        end else if (tx_in_tlp && beat.tlp_end) begin
          tx_in_tlp = 1'b0;
          if (tx_corrupt) begin
            beat.data[beat.end_lane] ^= 32'h8000_0000;
            ctl.injected_tx_lcrc++;
            flags[0] = 1'b1;
          end
        end
        spoiled = spoil_dllp(beat, ctl.tx_bad_dllp);
        if (spoiled != '0) ctl.injected_tx_dllp++;
        flags[4:1] = spoiled;
      end
      // Beats taken while LinkUp is low are discarded
      if (!up || !was_up) begin
        tx_in_tlp = 1'b0;
        beat      = '0;
        flags     = '0;
      end
      partner_beat_o   <= beat;
      partner_inject_o <= flags;

      // Ready held across a link-down
      case (hold_phase)
        HOLD_IDLE: begin
          if (ctl.hold_ready_arm && up && !phy_tx_ready_o && phy_tx_i.valid === 1'b1 &&
              phy_tx_i.tlp_start === 1'b1) begin
            ctl.hold_ready_arm = 1'b0;
            ctl.hold_busy      = 1'b1;
            ctl.ready_holds++;
            ctl.link_down(ctl.hold_down_cycles);
            held_beat      = phy_tx_i;
            old_start_seen = 1'b0;
            hold_phase     = HOLD_DOWN;
          end
        end
        HOLD_DOWN: begin
          if (up) begin
            hold_timer = ctl.hold_after_up;
            hold_phase = HOLD_UP;
          end
        end
        HOLD_UP: begin
          if (hold_timer != 0) begin
            hold_timer--;
          end else begin
            hold_timer = ctl.hold_watch;
            hold_phase = HOLD_WATCH;
          end
        end
        default: begin
          if (hold_timer != 0 && up) begin
            hold_timer--;
          end else begin
            ctl.hold_busy = 1'b0;
            hold_phase    = HOLD_IDLE;
          end
        end
      endcase

      tx_accum += ctl.rate_num;
      fire = (tx_accum >= ctl.rate_den);
      if (fire) tx_accum -= ctl.rate_den;
      phy_tx_ready_o <= fire && hold_phase != HOLD_DOWN && hold_phase != HOLD_UP &&
                        tx_gap_left == 0;
      if (tx_gap_left != 0) tx_gap_left--;
    end
  end

endmodule

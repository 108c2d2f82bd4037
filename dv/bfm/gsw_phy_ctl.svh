// ============================================================================
// gsw_phy_ctl.svh : PHY model settings, fault requests and counters
// ============================================================================

// Included in gsw_tb_pkg. One object per port, read by gsw_phy_model.
// Direction names follow the switch: rx is partner to switch, tx is switch to
// partner.
class gsw_phy_ctl;
  int port;

  // --------------------------------------------------------------------------
  // Pacing
  // --------------------------------------------------------------------------
  // A beat slot opens when the accumulator passes rate_den. 4444/8125 is
  // 2.222 ns per cycle against 4.0625 ns per 32 bytes at x4 Gen4.
  int unsigned rate_num   = 4444;
  int unsigned rate_den   = 8125;
  int unsigned rate_phase = 0;

  // --------------------------------------------------------------------------
  // LinkUp
  // --------------------------------------------------------------------------
  int unsigned up_delay    = 24;
  int unsigned down_cycles;
  bit          hold_down;

  // LinkUp stays high for disable_lag cycles after link_disable_i rises, as a
  // PHY does while it takes the link to Disabled. The switch then closes a TLP
  // in flight on a live link, where the partner and the link checker see it.
  int unsigned disable_lag;

  // --------------------------------------------------------------------------
  // Fault requests
  // --------------------------------------------------------------------------
  // Pending counts apply to the next TLPs or DLLPs in that direction. Rates are
  // per 1,000 TLPs.
  int unsigned rx_bad_lcrc;
  int unsigned rx_nullify;
  int unsigned rx_bad_dllp;
  int unsigned tx_bad_lcrc;
  int unsigned tx_bad_dllp;
  int unsigned rx_framing;
  int unsigned rx_nested;
  int unsigned rx_clash;
  int unsigned rx_lcrc_per_mille;
  int unsigned tx_lcrc_per_mille;

  // Ordinals of chosen TLPs to corrupt, counted as rx_tlps and tx_tlps count
  longint unsigned rx_lcrc_pick[$];
  longint unsigned tx_lcrc_pick[$];

  // --------------------------------------------------------------------------
  // Ready held across a link-down
  // --------------------------------------------------------------------------
  // Once armed, the first TLP start that the model does not take holds ready
  // low. LinkUp then falls for hold_down_cycles, and ready stays low until
  // hold_after_up cycles after LinkUp rises again. That start must be
  // withdrawn and never offered on the new link, which is watched for
  // hold_watch cycles.
  bit          hold_ready_arm;
  int unsigned hold_down_cycles = 40;
  int unsigned hold_after_up    = 8;
  int unsigned hold_watch       = 2000;

  // --------------------------------------------------------------------------
  // Ready gap after a transmit start
  // --------------------------------------------------------------------------
  // Once armed, the next TLP start that the model takes is followed by
  // tx_gap_cycles cycles with ready low
  bit          tx_gap_arm;
  int unsigned tx_gap_cycles;

  // --------------------------------------------------------------------------
  // Transmit checks
  // --------------------------------------------------------------------------
  bit check_tx_stable = 1'b1;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  longint unsigned tx_offered;
  longint unsigned tx_tlp_beats;
  longint unsigned tx_moved;
  longint unsigned tx_tlps;
  longint unsigned rx_beats;
  longint unsigned rx_tlps;
  longint unsigned injected_rx_lcrc;
  longint unsigned injected_rx_nullify;
  longint unsigned injected_rx_dllp;
  longint unsigned injected_rx_framing;
  longint unsigned injected_rx_nested;
  longint unsigned injected_rx_clash;
  longint unsigned injected_tx_lcrc;
  longint unsigned injected_tx_dllp;
  longint unsigned link_drops;
  longint unsigned ready_holds;
  longint unsigned old_starts_offered;
  longint unsigned tx_withdrawn;
  longint unsigned retrain_requests;
  bit              link_up;

  function new(int port_index);
    port = port_index;
  endfunction

  // Drop LinkUp for a number of cycles, then bring it up again
  function void link_down(int unsigned cycles);
    down_cycles = (cycles == 0) ? 1 : cycles;
  endfunction

  // True when the TLP with this ordinal is on a pick list, which it leaves
  function bit picked(bit transmit, longint unsigned ordinal);
    if (transmit) begin
      foreach (tx_lcrc_pick[index]) begin
        if (tx_lcrc_pick[index] == ordinal) begin
          tx_lcrc_pick.delete(index);
          return 1'b1;
        end
      end
    end else begin
      foreach (rx_lcrc_pick[index]) begin
        if (rx_lcrc_pick[index] == ordinal) begin
          rx_lcrc_pick.delete(index);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // True while a held start is pending or watched
  bit hold_busy;

  // Beat slots at line rate, or on every cycle when full is set
  function void set_rate(bit full);
    if (full) begin
      rate_num = 1;
      rate_den = 1;
    end else begin
      rate_num = 4444;
      rate_den = 8125;
    end
  endfunction

  // Fraction of offered transmit beats that carried TLP bytes, from snapshots
  function real tx_utilisation(longint unsigned offered_start, longint unsigned busy_start);
    longint unsigned offered = tx_offered - offered_start;
    if (offered == 0) return 0.0;
    return real'(tx_tlp_beats - busy_start) / real'(offered);
  endfunction
endclass

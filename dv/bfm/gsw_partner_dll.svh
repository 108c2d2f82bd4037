// ============================================================================
// gsw_partner_dll.svh : link-partner data link layer and flow control
// ============================================================================

// Included in gsw_tb_pkg. gsw_partner_bfm calls step() once a cycle.

typedef enum int {
  PARTNER_DOWN,
  PARTNER_INIT,
  PARTNER_ACTIVE
} partner_state_e;

typedef enum int {
  FC_IDLE,
  FC_INIT1,
  FC_INIT2,
  FC_DONE
} fc_phase_e;

class gsw_replay_entry;
  int     seq;
  dw_q_t  frame;
  gsw_tlp tlp;
endclass

class gsw_credit_release;
  longint due;
  int     vc;
  int     cls;
  int     hdr;
  int     data;
endclass

class gsw_partner;
  localparam bit [2:0] FMT_PREFIX = 3'b100;

  int port;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Initial advertisement per VC and class (P, NP, Cpl); 0 means infinite
  int       adv_hdr[2][3];
  int       adv_data[2][3];
  bit       vc1_enable;
  bit [7:0] vc1_tc_mask;

  int       ack_latency      = 40;
  int       replay_timeout   = 3000;
  int       release_delay    = 4;
  bit       withhold[2][3];
  int       updatefc_refresh = 4000;
  int       initfc_gap       = 8;
  int       initfc_delay;
  int       dllp_wait_limit  = 6;
  bit       keep_rx          = 1'b1;
  bit       trace;
  bit       drop_acks;
  bit       mute_acks;
  bit       hold_tx;
  bit       keep_nullified;
  int       tlp_beat_gap;

  // One pause in the next TLP frame, after the beat that reaches DW tx_pause_dws
  // of the frame; the request lapses when that frame ends first
  int       tx_pause_dws;
  int       tx_pause_cycles;
  bit       auto_complete;
  bit [15:0] completer_id;

  // ==========================================================================
  // State
  // ==========================================================================
  partner_state_e state;
  fc_phase_e      phase[2];
  bit             link_up;

  // Transmit DLL
  gsw_tlp          tx_q[$];
  gsw_replay_entry replay_buf[$];
  int              replay_index = -1;
  int              replay_timer;
  int              replay_num;
  int              next_tx_seq;
  int              ackd_seq = 4095;
  dw_q_t           tx_frame;
  int              tx_pos;
  int              tx_gap_left;
  bit              tx_frame_active;
  bit              tx_frame_nullify;
  bit [31:0]       raw_dllps[$];

  // Receive DLL
  dw_q_t           rx_frame;
  bit              rx_in_tlp;
  bit              rx_frame_injected;
  longint          rx_first_cycle;
  int              next_rcv_seq;
  bit              nak_scheduled;
  bit              nak_pending;
  bit              ack_pending;
  bit              ack_now;
  int              ack_timer;
  int              urgent_wait;

  // Switch advertisement and our consumption, modulo the field widths
  int              cl_hdr[2][3];
  int              cl_data[2][3];
  int              cc_hdr[2][3];
  int              cc_data[2][3];
  bit              inf_hdr[2][3];
  bit              inf_data[2][3];
  int              init_hdr[2][3];
  int              init_data[2][3];
  bit [2:0]        got_init[2];
  bit              seen_init2[2];
  bit              trio_sent[2];
  int              init_index[2];
  int              init_gap[2];

  // Our advertisement and the switch's consumption; link_hdr and link_data
  // hold the initial advertisement of the current link
  int              link_hdr[2][3];
  int              link_data[2][3];
  int              ca_hdr[2][3];
  int              ca_data[2][3];
  int              cr_hdr[2][3];
  int              cr_data[2][3];
  int              held_hdr[2][3];
  int              held_data[2][3];
  bit              update_pending[2][3];
  int              refresh_timer;
  gsw_credit_release release_q[$];

  // Received TLPs and completer memory
  gsw_tlp          rx_q[$];
  dw_q_t           nullified_frames[$];
  bit [31:0]       memory[bit [63:0]];

  // ==========================================================================
  // Counters
  // ==========================================================================
  longint unsigned tx_tlps;
  longint unsigned tx_replayed;
  longint unsigned tx_nullified;
  longint unsigned replays;
  longint unsigned replay_rollovers;
  longint unsigned rx_tlps;
  longint unsigned rx_payload_dws;
  longint unsigned rx_duplicates;
  longint unsigned rx_bad_lcrc;
  longint unsigned rx_nullified;
  longint unsigned rx_seq_gaps;
  longint unsigned acks_sent;
  longint unsigned naks_sent;
  longint unsigned acks_rcvd;
  longint unsigned naks_rcvd;
  longint unsigned bad_dllps;
  longint unsigned unknown_dllps;
  longint unsigned updatefc_sent;
  longint unsigned updatefc_rcvd;
  longint unsigned lost_tlps;
  longint unsigned link_drops;
  longint unsigned stall_cycles[2][3];

  function new(int port_index);
    port         = port_index;
    completer_id = {port_bus(port_index), 8'h00};
    set_credits_default();
  endfunction

  // ==========================================================================
  // Test interface
  // ==========================================================================
  // Advertisement settings take effect at the next FC init of the link.
  // Finite P and NP credits, infinite completion credits.
  function void set_credits_default();
    adv_hdr  = '{'{64, 32, 0}, '{16, 8, 0}};
    adv_data = '{'{512, 32, 0}, '{64, 8, 0}};
  endfunction

  function void set_credits_infinite();
    adv_hdr  = '{'{0, 0, 0}, '{0, 0, 0}};
    adv_data = '{'{0, 0, 0}, '{0, 0, 0}};
  endfunction

  function void set_credits(int vc, tlp_class_e cls, int hdr, int data);
    adv_hdr[vc][int'(cls)]  = hdr;
    adv_data[vc][int'(cls)] = data;
  endfunction

  // 2 KB of 20-byte non-posted header credits (0x66), released only on request
  function void set_worked_example();
    adv_hdr[0][int'(CLASS_NP)]  = 'h66;
    withhold[0][int'(CLASS_NP)] = 1'b1;
  endfunction

  // Queue a TLP for transmission into the switch, in order
  function void send(gsw_tlp tlp);
    tlp.port = port;
    tx_q.push_back(tlp);
  endfunction

  // Queue a raw DLLP body ahead of every other DLLP
  function void send_dllp(bit [31:0] body);
    raw_dllps.push_back(body);
  endfunction

  // Return the credits held back for one class
  function void release_held(int vc, tlp_class_e cls);
    int index = int'(cls);
    if (held_hdr[vc][index] != 0 || held_data[vc][index] != 0) begin
      ca_hdr[vc][index]          = (ca_hdr[vc][index] + held_hdr[vc][index]) & 'hFF;
      ca_data[vc][index]         = (ca_data[vc][index] + held_data[vc][index]) & 'hFFF;
      held_hdr[vc][index]        = 0;
      held_data[vc][index]       = 0;
      update_pending[vc][index]  = 1'b1;
    end
  endfunction

  function bit pop_rx(output gsw_tlp tlp);
    if (rx_q.size() == 0) begin
      tlp = null;
      return 0;
    end
    tlp = rx_q.pop_front();
    return 1;
  endfunction

  function bit active();
    return state == PARTNER_ACTIVE;
  endfunction

  function bit vc_ready(int vc);
    return phase[vc] == FC_DONE;
  endfunction

  // Nothing queued, in flight or unacknowledged
  function bit idle();
    return tx_q.size() == 0 && replay_buf.size() == 0 && !tx_frame_active;
  endfunction

  function string status();
    return $sformatf({"port %0d %s VC0 %s VC1 %s got %b/%b tx %0d rx %0d acks %0d/%0d ",
                      "naks %0d/%0d upd %0d/%0d replays %0d bad %0d dllp %0d unknown %0d"},
                     port, state.name(), phase[0].name(), phase[1].name(), got_init[0],
                     got_init[1], tx_tlps, rx_tlps, acks_sent, acks_rcvd, naks_sent, naks_rcvd,
                     updatefc_sent, updatefc_rcvd, replays, rx_bad_lcrc, bad_dllps,
                     unknown_dllps);
  endfunction

  function int vc_of(gsw_tlp tlp);
    return vc1_tc_mask[charged_dw0(tlp)[22:20]] ? 1 : 0;
  endfunction

  // A TLP is charged on the first DW behind any prefix, with data credits
  // from its Length field whatever payload the frame carries
  function bit [31:0] charged_dw0(gsw_tlp tlp);
    foreach (tlp.hdr[index]) begin
      if (tlp.hdr[index][31:29] != FMT_PREFIX) return tlp.hdr[index];
    end
    return tlp.hdr[0];
  endfunction

  function int charged_class(gsw_tlp tlp);
    bit [31:0] dw0;
    dw0 = charged_dw0(tlp);
    if (dw0[28:24] == TYPE_CPL || dw0[28:24] == TYPE_CPLLK) return int'(CLASS_CPL);
    if (dw0[28:27] == 2'b10 || (dw0[28:24] == TYPE_MRD && dw0[30])) return int'(CLASS_P);
    return int'(CLASS_NP);
  endfunction

  function int charged_data(gsw_tlp tlp);
    bit [31:0] dw0;
    dw0 = charged_dw0(tlp);
    if (!dw0[30]) return 0;
    return ((dw0[9:0] == 0) ? 1024 + 3 : int'(dw0[9:0]) + 3) / 4;
  endfunction

  // ==========================================================================
  // Cycle step
  // ==========================================================================
  function void step(bit link_up_now, phy_beat_t rx_beat, bit [4:0] rx_injected, bit take,
                     output phy_beat_t tx_beat);
    tx_beat = '0;
    if (link_up_now != link_up) link_change(link_up_now);
    if (!link_up) return;
    if (rx_beat.valid) receive_beat(rx_beat, rx_injected);
    tick();
    if (take) tx_beat = build_beat();
  endfunction

  // ==========================================================================
  // Link up and down
  // ==========================================================================
  function void link_change(bit up);
    link_up = up;
    if (trace) tb_note($sformatf("port %0d LinkUp %0b", port, up));
    foreach (observers[index]) observers[index].link_changed(port, up);
    if (!up) begin
      if (state != PARTNER_DOWN) link_drops++;
      foreach (replay_buf[index]) begin
        lost_tlps++;
        foreach (observers[obs]) observers[obs].tlp_lost(port, replay_buf[index].tlp);
      end
      reset_dll();
    end else begin
      reset_dll();
      state = PARTNER_INIT;
      start_vc(0);
    end
  endfunction

  function void reset_dll();
    state            = PARTNER_DOWN;
    replay_buf.delete();
    replay_index     = -1;
    replay_timer     = 0;
    replay_num       = 0;
    next_tx_seq      = 0;
    ackd_seq         = 4095;
    tx_frame.delete();
    tx_pos           = 0;
    tx_gap_left      = 0;
    tx_frame_active  = 1'b0;
    tx_frame_nullify = 1'b0;
    raw_dllps.delete();
    rx_frame.delete();
    rx_in_tlp        = 1'b0;
    next_rcv_seq     = 0;
    nak_scheduled    = 1'b0;
    nak_pending      = 1'b0;
    ack_pending      = 1'b0;
    ack_now          = 1'b0;
    ack_timer        = 0;
    urgent_wait      = 0;
    refresh_timer    = 0;
    release_q.delete();
    for (int vc = 0; vc < 2; vc++) begin
      phase[vc]      = FC_IDLE;
      got_init[vc]   = '0;
      seen_init2[vc] = 1'b0;
      trio_sent[vc]  = 1'b0;
      init_index[vc] = 0;
      init_gap[vc]   = 0;
      for (int cls = 0; cls < 3; cls++) begin
        cc_hdr[vc][cls]         = 0;
        cc_data[vc][cls]        = 0;
        cl_hdr[vc][cls]         = 0;
        cl_data[vc][cls]        = 0;
        held_hdr[vc][cls]       = 0;
        held_data[vc][cls]      = 0;
        update_pending[vc][cls] = 1'b0;
      end
    end
  endfunction

  function void start_vc(int vc);
    phase[vc]      = FC_INIT1;
    got_init[vc]   = '0;
    seen_init2[vc] = 1'b0;
    trio_sent[vc]  = 1'b0;
    init_index[vc] = 0;
    init_gap[vc]   = initfc_delay;
    for (int cls = 0; cls < 3; cls++) begin
      link_hdr[vc][cls]  = adv_hdr[vc][cls];
      link_data[vc][cls] = adv_data[vc][cls];
      ca_hdr[vc][cls]    = adv_hdr[vc][cls];
      ca_data[vc][cls]   = adv_data[vc][cls];
      cr_hdr[vc][cls]  = 0;
      cr_data[vc][cls] = 0;
    end
  endfunction

  // VC1 leaves when software clears its enable, and starts from FC_INIT1 when
  // it is enabled again. Credits held for it are forgotten.
  function void leave_vc(int vc);
    gsw_credit_release kept[$];
    phase[vc]      = FC_IDLE;
    got_init[vc]   = '0;
    seen_init2[vc] = 1'b0;
    trio_sent[vc]  = 1'b0;
    for (int cls = 0; cls < 3; cls++) begin
      cc_hdr[vc][cls]         = 0;
      cc_data[vc][cls]        = 0;
      cl_hdr[vc][cls]         = 0;
      cl_data[vc][cls]        = 0;
      held_hdr[vc][cls]       = 0;
      held_data[vc][cls]      = 0;
      update_pending[vc][cls] = 1'b0;
    end
    foreach (release_q[index]) begin
      if (release_q[index].vc != vc) kept.push_back(release_q[index]);
    end
    release_q = kept;
  endfunction

  function void finish_vc(int vc);
    if (trace) tb_note($sformatf("port %0d VC%0d FC init done", port, vc));
    phase[vc] = FC_DONE;
    if (vc == 0) state = PARTNER_ACTIVE;
  endfunction

  // ==========================================================================
  // Timers
  // ==========================================================================
  function void tick();
    if (ack_pending) ack_timer++;

    if (replay_buf.size() != 0 && replay_index < 0) begin
      replay_timer++;
      if (replay_timer >= replay_timeout) start_replay();
    end else if (replay_buf.size() == 0) begin
      replay_timer = 0;
    end

    for (int vc = 0; vc < 2; vc++) begin
      if (init_gap[vc] > 0) init_gap[vc]--;
    end

    if (vc1_enable && phase[0] == FC_DONE && phase[1] == FC_IDLE) start_vc(1);

    refresh_timer++;
    if (refresh_timer >= updatefc_refresh) begin
      refresh_timer = 0;
      for (int vc = 0; vc < 2; vc++) begin
        for (int cls = 0; cls < 3; cls++) begin
          if (phase[vc] == FC_DONE && (link_hdr[vc][cls] != 0 || link_data[vc][cls] != 0)) begin
            update_pending[vc][cls] = 1'b1;
          end
        end
      end
    end

    while (release_q.size() != 0 && release_q[0].due <= longint'(cycle)) begin
      gsw_credit_release item = release_q.pop_front();
      if (withhold[item.vc][item.cls]) begin
        held_hdr[item.vc][item.cls]  += item.hdr;
        held_data[item.vc][item.cls] += item.data;
      end else begin
        ca_hdr[item.vc][item.cls]         = (ca_hdr[item.vc][item.cls] + item.hdr) & 'hFF;
        ca_data[item.vc][item.cls]        = (ca_data[item.vc][item.cls] + item.data) & 'hFFF;
        update_pending[item.vc][item.cls] = 1'b1;
      end
    end
  endfunction

  function void start_replay();
    if (trace) tb_note($sformatf("port %0d replay of %0d TLPs", port, replay_buf.size()));
    replay_num++;
    if (replay_num == 4) begin
      replay_rollovers++;
      replay_num = 0;
    end
    replays++;
    replay_index = 0;
    replay_timer = 0;
  endfunction

  // ==========================================================================
  // Receive path
  // ==========================================================================
  function void receive_beat(phy_beat_t beat, bit [4:0] injected);
    int tlp_last_lane = -1;

    if (beat.tlp_start) begin
      if (rx_in_tlp) tb_error($sformatf("port %0d: TLP start inside a TLP", port));
      rx_in_tlp         = 1'b1;
      rx_frame_injected = 1'b0;
      rx_first_cycle    = longint'(cycle);
      rx_frame.delete();
    end

    if (rx_in_tlp) begin
      tlp_last_lane = beat.tlp_end ? int'(beat.end_lane) : 7;
      for (int lane = 0; lane <= tlp_last_lane; lane++) rx_frame.push_back(beat.data[lane]);
      rx_frame_injected |= injected[0];
      if (beat.tlp_end) begin
        rx_in_tlp = 1'b0;
        process_frame(beat.nullify, rx_frame_injected);
      end
    end else if (beat.tlp_end || beat.nullify) begin
      tb_error($sformatf("port %0d: TLP end or nullify outside a TLP", port));
    end

    for (int slot = 0; slot < 4; slot++) begin
      if (beat.dllp_valid[slot]) begin
        if (2 * slot <= tlp_last_lane) begin
          tb_error($sformatf("port %0d: DLLP slot %0d overlaps TLP lane %0d", port, slot,
                             tlp_last_lane));
        end
        process_dllp(beat.data[2*slot], beat.data[2*slot+1], injected[1+slot]);
      end
    end
  endfunction

  function void schedule_nak();
    if (!nak_scheduled) begin
      nak_scheduled = 1'b1;
      nak_pending   = 1'b1;
    end
  endfunction

  function void process_frame(bit nullify, bit injected);
    int        count = rx_frame.size();
    bit [31:0] crc;
    int        seq;

    if (count < 5) begin
      tb_error($sformatf("port %0d: frame of %0d DWs", port, count));
      return;
    end
    crc = lcrc_register(rx_frame, count - 1);

    if (nullify && rx_frame[count-1] == crc) begin
      rx_nullified++;
      if (keep_nullified) nullified_frames.push_back(rx_frame);
      return;
    end
    if (nullify || rx_frame[count-1] != ~crc) begin
      rx_bad_lcrc++;
      if (!injected) begin
        tb_error($sformatf("port %0d: bad LCRC from the switch (nullify %0b)", port, nullify));
      end
      schedule_nak();
      return;
    end

    seq = int'(rx_frame[0][11:0]);
    if (rx_frame[0][31:12] != 0) begin
      tb_error($sformatf("port %0d: sequence DW %08h has reserved bits set", port, rx_frame[0]));
    end
    if (phase[0] == FC_IDLE || phase[0] == FC_INIT1) begin
      tb_error($sformatf("port %0d: TLP before FC_INIT2", port));
      return;
    end

    if (seq == next_rcv_seq) begin
      next_rcv_seq  = (next_rcv_seq + 1) & 'hFFF;
      nak_scheduled = 1'b0;
      if (!ack_pending) ack_timer = 0;
      ack_pending = 1'b1;
      accept_tlp(seq, count);
    end else if (((next_rcv_seq - 1 - seq) & 'hFFF) < 2048) begin
      rx_duplicates++;
      ack_pending = 1'b1;
      ack_now     = 1'b1;
    end else begin
      rx_seq_gaps++;
      if (!nak_scheduled) begin
        tb_error($sformatf("port %0d: sequence %0d, expected %0d, with no error before",
                           port, seq, next_rcv_seq));
      end
      schedule_nak();
    end
  endfunction

  function void accept_tlp(int seq, int count);
    gsw_tlp tlp = new();
    string  why;
    int     vc;
    int     cls;
    int     credits;

    why = tlp.from_dws(rx_frame, 1, count - 2);
    if (why != "") begin
      tb_error($sformatf("port %0d: malformed TLP from the switch: %s", port, why));
      return;
    end
    tlp.port        = port;
    tlp.seq         = seq;
    tlp.first_cycle = rx_first_cycle;
    tlp.last_cycle  = longint'(cycle);
    vc              = vc_of(tlp);
    tlp.vc          = vc;
    cls             = int'(tlp.tclass());
    credits         = tlp.data_credits();
    rx_tlps++;
    rx_payload_dws += tlp.payload.size();

    if (phase[vc] == FC_INIT2) begin
      finish_vc(vc);
    end else if (phase[vc] != FC_DONE) begin
      tb_error($sformatf("port %0d: TLP on VC%0d before its FC init", port, vc));
    end

    // Receiver overflow check
    cr_hdr[vc][cls]  = (cr_hdr[vc][cls] + 1) & 'hFF;
    cr_data[vc][cls] = (cr_data[vc][cls] + credits) & 'hFFF;
    if (link_hdr[vc][cls] != 0 && ((ca_hdr[vc][cls] - cr_hdr[vc][cls]) & 'hFF) >= 128) begin
      tb_error($sformatf("port %0d: header credit overflow VC%0d class %0d", port, vc, cls));
    end
    if (link_data[vc][cls] != 0 && credits != 0 &&
        ((ca_data[vc][cls] - cr_data[vc][cls]) & 'hFFF) >= 2048) begin
      tb_error($sformatf("port %0d: data credit overflow VC%0d class %0d", port, vc, cls));
    end
    queue_release(vc, cls, 1, credits);

    if (trace) tb_note($sformatf("port %0d rx seq %0d %s", port, seq, tlp.sprint()));
    if (keep_rx) rx_q.push_back(tlp);
    foreach (observers[index]) observers[index].tlp_received(port, tlp);
    if (auto_complete) complete(tlp);
  endfunction

  function void queue_release(int vc, int cls, int hdr, int data);
    gsw_credit_release item = new();
    item.due  = longint'(cycle) + longint'(release_delay);
    item.vc   = vc;
    item.cls  = cls;
    item.hdr  = hdr;
    item.data = data;
    release_q.push_back(item);
  endfunction

  function void process_dllp(bit [31:0] body, bit [31:0] crc_lane, bit injected);
    dllp_info_t info;
    int         cls;

    if (crc_lane != {16'h0000, dllp_crc16(body)}) begin
      bad_dllps++;
      if (!injected) tb_error($sformatf("port %0d: bad DLLP CRC on %08h", port, body));
      return;
    end
    info = dllp_parse(body);
    cls  = int'(info.cls);

    case (info.kind)
      DLLP_ACK, DLLP_NAK: begin
        if (info.kind == DLLP_NAK) naks_rcvd++;
        else acks_rcvd++;
        if (state == PARTNER_ACTIVE && !(drop_acks && info.kind == DLLP_ACK)) begin
          on_acknak(info.kind == DLLP_NAK, info.seq);
        end
      end
      DLLP_INIT1, DLLP_INIT2: begin
        if (info.vc > 1) begin
          tb_error($sformatf("port %0d: InitFC for VC%0d", port, info.vc));
        end else if (phase[info.vc] == FC_INIT1) begin
          cl_hdr[info.vc][cls]    = info.hdr_fc;
          cl_data[info.vc][cls]   = info.data_fc;
          inf_hdr[info.vc][cls]   = (info.hdr_fc == 0);
          inf_data[info.vc][cls]  = (info.data_fc == 0);
          init_hdr[info.vc][cls]  = info.hdr_fc;
          init_data[info.vc][cls] = info.data_fc;
          got_init[info.vc][cls]  = 1'b1;
          if (info.kind == DLLP_INIT2) seen_init2[info.vc] = 1'b1;
        end else if (phase[info.vc] == FC_INIT2 && info.kind == DLLP_INIT2) begin
          fc_init2_event(info.vc);
        end
      end
      DLLP_UPDATE: begin
        updatefc_rcvd++;
        if (info.vc > 1) begin
          tb_error($sformatf("port %0d: UpdateFC for VC%0d", port, info.vc));
        end else if (phase[info.vc] == FC_INIT2 || phase[info.vc] == FC_DONE) begin
          if (phase[info.vc] == FC_INIT2) fc_init2_event(info.vc);
          if (!inf_hdr[info.vc][cls]) cl_hdr[info.vc][cls] = info.hdr_fc;
          if (!inf_data[info.vc][cls]) cl_data[info.vc][cls] = info.data_fc;
        end
      end
      default: unknown_dllps++;
    endcase
  endfunction

  // Accept s when ((NTS-1) - s) mod 4096 <= ((NTS-1) - AckD) mod 4096
  function void on_acknak(bit nak, int seq);
    int last_sent = (next_tx_seq - 1) & 'hFFF;
    int purged    = 0;

    if (((last_sent - seq) & 'hFFF) > ((last_sent - ackd_seq) & 'hFFF)) begin
      tb_error($sformatf("port %0d: %s %0d outside window (next %0d, acked %0d)", port,
                         nak ? "Nak" : "Ack", seq, next_tx_seq, ackd_seq));
      return;
    end

    while (replay_buf.size() != 0 && ((seq - replay_buf[0].seq) & 'hFFF) < 2048) begin
      gsw_replay_entry entry = replay_buf.pop_front();
      foreach (observers[index]) observers[index].tlp_acked(port, entry.tlp);
      purged++;
    end
    ackd_seq = seq;
    if (purged != 0) begin
      replay_timer = 0;
      replay_num   = 0;
    end
    if (replay_index >= 0) begin
      replay_index = (replay_index > purged) ? replay_index - purged : 0;
    end
    if (nak && replay_buf.size() != 0) start_replay();
  endfunction

  // ==========================================================================
  // Completer
  // ==========================================================================
  function void complete(gsw_tlp request);
    dw_q_t  data;
    gsw_tlp reply;
    int     low;
    int     high;
    int     bytes;

    if (request.is_mwr()) begin
      foreach (request.payload[index]) begin
        memory[request.address() + 64'(index * 4)] = request.payload[index];
      end
      return;
    end
    if (request.tclass() != CLASS_NP) return;

    if (request.is_mrd()) begin
      for (int index = 0; index < request.length_dw(); index++) begin
        bit [63:0] addr = request.address() + 64'(index * 4);
        data.push_back(memory.exists(addr) ? memory[addr] : 32'h0);
      end
      low   = lowest_be(request.first_be());
      high  = (request.length_dw() == 1) ? highest_be(request.first_be())
                                         : highest_be(request.last_be());
      bytes = (request.length_dw() - 1) * 4 + high + 1 - low;
      reply = tlp_completion(completer_id, STATUS_SC, request.requester_id(), request.tag(),
                             {request.address()[6:2], 2'(low)}, 12'(bytes), data, request.tc());
    end else if (request.is_cfg() && request.tlp_type() == TYPE_CFG0) begin
      if (!request.has_data()) data.push_back(32'h0);
      reply = tlp_completion(completer_id, STATUS_SC, request.requester_id(), request.tag(),
                             7'h0, 12'd4, data, request.tc());
    end else begin
      reply = tlp_completion(completer_id, STATUS_UR, request.requester_id(), request.tag(),
                             7'h0, 12'd4, data, request.tc());
    end
    tlp_set_attr(reply, request.ro(), request.ns(), request.ido());
    send(reply);
  endfunction

  static function int lowest_be(bit [3:0] be);
    for (int index = 0; index < 4; index++) if (be[index]) return index;
    return 0;
  endfunction

  static function int highest_be(bit [3:0] be);
    for (int index = 3; index >= 0; index--) if (be[index]) return index;
    return 0;
  endfunction

  // ==========================================================================
  // Transmit path
  // ==========================================================================
  // Credit check: (CL - (CC + need)) mod 2^F <= 2^F / 2
  function bit credits_ok(int vc, int cls, int data);
    if (!inf_hdr[vc][cls] && ((cl_hdr[vc][cls] - (cc_hdr[vc][cls] + 1)) & 'hFF) > 128) return 0;
    if (data != 0 && !inf_data[vc][cls] &&
        ((cl_data[vc][cls] - (cc_data[vc][cls] + data)) & 'hFFF) > 2048) begin
      return 0;
    end
    return 1;
  endfunction

  function void start_frame();
    gsw_tlp          tlp;
    gsw_replay_entry entry;
    dw_q_t           body;
    bit [31:0]       crc;
    int              vc;
    int              cls;
    int              data;

    if (state != PARTNER_ACTIVE) return;

    if (replay_index >= 0) begin
      if (replay_index < replay_buf.size()) begin
        tx_frame         = replay_buf[replay_index].frame;
        replay_index++;
        tx_pos           = 0;
        tx_frame_active  = 1'b1;
        tx_frame_nullify = 1'b0;
        tx_replayed++;
        return;
      end
      replay_index = -1;
    end

    if (hold_tx || tx_q.size() == 0) return;
    if (((next_tx_seq - 1 - ackd_seq) & 'hFFF) >= 2047) return;
    tlp  = tx_q[0];
    vc   = vc_of(tlp);
    cls  = charged_class(tlp);
    data = charged_data(tlp);
    if (phase[vc] != FC_DONE) return;
    if (!credits_ok(vc, cls, data) && !tlp.tx_ignore_credits) begin
      stall_cycles[vc][cls]++;
      return;
    end

    tlp.to_dws(body);
    body.push_front({20'h0, 12'(next_tx_seq)});
    crc = lcrc_register(body, body.size());

    // A nullified copy takes no sequence number, credit or replay slot, and
    // the same TLP goes again as the next frame. A truncated copy ends after
    // the sequence DW and tx_truncate_dws TLP DWs. Its tag is inverted, so its
    // copies at the egress are told from those of the TLP sent whole.
    if (tlp.tx_nullify) begin
      tlp.tx_nullify = 1'b0;
      if (tlp.tx_truncate_dws > 1 && tlp.tx_truncate_dws < body.size() - 1) begin
        body          = body[0:tlp.tx_truncate_dws];
        body[2][15:8] = ~body[2][15:8];
        crc           = lcrc_register(body, body.size());
      end
      tlp.tx_truncate_dws = 0;
      body.push_back(crc);
      tx_frame         = body;
      tx_pos           = 0;
      tx_frame_active  = 1'b1;
      tx_frame_nullify = 1'b1;
      tx_nullified++;
      return;
    end

    void'(tx_q.pop_front());
    body.push_back(~crc);
    cc_hdr[vc][cls]  = (cc_hdr[vc][cls] + 1) & 'hFF;
    cc_data[vc][cls] = (cc_data[vc][cls] + data) & 'hFFF;

    entry       = new();
    entry.seq   = next_tx_seq;
    entry.frame = body;
    entry.tlp   = tlp;
    replay_buf.push_back(entry);
    tlp.seq         = next_tx_seq;
    tlp.vc          = vc;
    tlp.first_cycle = longint'(cycle);
    next_tx_seq     = (next_tx_seq + 1) & 'hFFF;

    tx_frame         = body;
    tx_pos           = 0;
    tx_frame_active  = 1'b1;
    tx_frame_nullify = 1'b0;
    if (tlp.tx_bad_lcrc) begin
      tlp.tx_bad_lcrc = 1'b0;
      if (tlp.tx_truncate_dws > 1 && tlp.tx_truncate_dws < body.size() - 2) begin
        tx_frame          = body[0:tlp.tx_truncate_dws];
        tx_frame[2][15:8] = ~tx_frame[2][15:8];
        tx_frame.push_back(~lcrc_register(tx_frame, tx_frame.size()));
      end
      tlp.tx_truncate_dws = 0;
      tx_frame[tx_frame.size()-1] ^= 32'h0000_0001;
    end
    tx_tlps++;
    if (trace) tb_note($sformatf("port %0d tx seq %0d %s", port, tlp.seq, tlp.sprint()));
    foreach (observers[index]) observers[index].tlp_sent(port, tlp);
  endfunction

  function bit urgent_dllp();
    return raw_dllps.size() != 0 || nak_pending ||
           (ack_pending && !mute_acks && (ack_now || ack_timer >= ack_latency));
  endfunction

  // Next DLLP body by priority: raw, Nak, Ack, UpdateFC, InitFC
  function bit next_dllp(output bit [31:0] body);
    body = '0;
    if (raw_dllps.size() != 0) begin
      body = raw_dllps.pop_front();
      return 1;
    end
    if (nak_pending) begin
      nak_pending = 1'b0;
      naks_sent++;
      body = dllp_acknak(1'b1, (next_rcv_seq - 1) & 'hFFF);
      return 1;
    end
    if (ack_pending && !mute_acks && (ack_now || ack_timer >= ack_latency)) begin
      ack_pending = 1'b0;
      ack_now     = 1'b0;
      acks_sent++;
      body = dllp_acknak(1'b0, (next_rcv_seq - 1) & 'hFFF);
      return 1;
    end
    for (int vc = 0; vc < 2; vc++) begin
      for (int cls = 0; cls < 3; cls++) begin
        if (update_pending[vc][cls] && phase[vc] == FC_DONE) begin
          update_pending[vc][cls] = 1'b0;
          updatefc_sent++;
          body = dllp_fc(DLLP_UPDATE, tlp_class_e'(cls), vc,
                         link_hdr[vc][cls] == 0 ? 0 : ca_hdr[vc][cls],
                         link_data[vc][cls] == 0 ? 0 : ca_data[vc][cls]);
          return 1;
        end
      end
    end
    for (int vc = 0; vc < 2; vc++) begin
      if ((phase[vc] == FC_INIT1 || phase[vc] == FC_INIT2) &&
          (init_index[vc] != 0 || init_gap[vc] == 0)) begin
        body = dllp_fc(phase[vc] == FC_INIT1 ? DLLP_INIT1 : DLLP_INIT2,
                       tlp_class_e'(init_index[vc]), vc, link_hdr[vc][init_index[vc]],
                       link_data[vc][init_index[vc]]);
        init_index[vc]++;
        if (init_index[vc] == 3) end_trio(vc);
        return 1;
      end
    end
    return 0;
  endfunction

  // FC_INIT2 ends only after one full InitFC2 set of ours, because the switch
  // leaves its own FC_INIT2 on an InitFC2 or a TLP and would otherwise wait.
  function void end_trio(int vc);
    init_index[vc] = 0;
    init_gap[vc]   = initfc_gap;
    if (phase[vc] == FC_INIT1 && got_init[vc] == 3'b111) begin
      phase[vc]     = FC_INIT2;
      trio_sent[vc] = 1'b0;
    end else if (phase[vc] == FC_INIT2) begin
      trio_sent[vc] = 1'b1;
      if (seen_init2[vc]) finish_vc(vc);
    end
  endfunction

  function void fc_init2_event(int vc);
    if (trio_sent[vc]) finish_vc(vc);
    else seen_init2[vc] = 1'b1;
  endfunction

  function phy_beat_t build_beat();
    phy_beat_t beat = '0;
    int        lane = 0;
    bit [31:0] body;

    // Idle slots inside a TLP carry nothing, since a DLLP may not split a TLP
    if (tx_frame_active && tx_pos != 0 && tx_gap_left != 0) begin
      tx_gap_left--;
      return beat;
    end

    if (!tx_frame_active && !(urgent_dllp() && urgent_wait >= dllp_wait_limit)) start_frame();

    if (tx_frame_active) begin
      beat.valid     = 1'b1;
      beat.tlp_start = (tx_pos == 0);
      while (lane < 8 && tx_pos < tx_frame.size()) begin
        beat.data[lane] = tx_frame[tx_pos];
        lane++;
        tx_pos++;
      end
      if (tx_pos == tx_frame.size()) begin
        beat.tlp_end    = 1'b1;
        beat.end_lane   = 3'(lane - 1);
        beat.nullify    = tx_frame_nullify;
        tx_frame_active = 1'b0;
        tx_pause_cycles = 0;
      end else begin
        lane        = 8;
        tx_gap_left = tlp_beat_gap;
        if (tx_pause_cycles != 0 && tx_pos >= tx_pause_dws) begin
          tx_gap_left     = tx_pause_cycles;
          tx_pause_cycles = 0;
        end
      end
    end

    for (int slot = (lane + 1) / 2; slot < 4; slot++) begin
      if (!next_dllp(body)) break;
      beat.data[2*slot]     = body;
      beat.data[2*slot+1]   = {16'h0000, dllp_crc16(body)};
      beat.dllp_valid[slot] = 1'b1;
      beat.valid            = 1'b1;
    end

    urgent_wait = urgent_dllp() ? urgent_wait + 1 : 0;
    return beat;
  endfunction
endclass

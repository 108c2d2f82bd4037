// ============================================================================
// tb_dll_rx.sv : receive data link layer unit testbench
// ============================================================================

`include "gsw_test_call.svh"

module tb_dll_rx;

  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
  import gsw_dll_tb_pkg::*;

  localparam int ACK_SLACK    = 24;
  localparam int WATCHDOG_MAX = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk_i  = 1'b0;
  logic rst_ni = 1'b0;

  always #1.111 clk_i = ~clk_i;

  phy_beat_t              phy_rx;
  dl_state_e              dl_state;
  logic [15:0]            acknak_limit;
  tlp_beat_t              tlp_out;
  tlp_verdict_t           verdict;
  dllp_t [DLLP_SLOTS-1:0] dllp_out;
  logic                   tlp_seen;
  logic                   acknak_valid;
  logic                   acknak_nak;
  seq_num_t               acknak_seq;
  logic                   acknak_taken;
  logic                   bad_tlp;
  logic                   bad_dllp;

  gsw_dl_rx u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phy_rx_i       (phy_rx),
    .dl_state_i     (dl_state),
    .acknak_limit_i (acknak_limit),
    .tlp_o          (tlp_out),
    .verdict_o      (verdict),
    .dllp_o         (dllp_out),
    .tlp_seen_o     (tlp_seen),
    .acknak_valid_o (acknak_valid),
    .acknak_nak_o   (acknak_nak),
    .acknak_seq_o   (acknak_seq),
    .acknak_taken_i (acknak_taken),
    .bad_tlp_o      (bad_tlp),
    .bad_dllp_o     (bad_dllp)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  string test_name;
  int    n_tlps         = 400;
  int    max_payload    = 32;
  int    pct_bad        = 0;
  int    pct_drop       = 0;
  int    pct_null       = 0;
  int    pct_dup        = 0;
  int    pct_gap_inside = 10;
  int    max_idle       = 2;
  int    pct_dllp       = 20;
  int    pct_bad_dllp   = 0;
  int    ack_ready_pct  = 100;
  int    rtt_min        = 20;
  int    rtt_max        = 60;
  int    partner_window = 64;
  int    partner_timer  = 1500;
  bit    check_latency  = 1'b0;
  int    cut_beats      = 0;
  int    clash_beat     = -1;
  int    clash_slot     = 0;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------
  int cycle;
  int errors;
  int epoch;
  bit trace;

  link_tlp unique_tlps[$];

  // Partner transmitter
  int p_nts;
  int p_ackd;
  int p_replay;
  int p_progress;
  int p_abs_id[$];
  int next_id;
  bit abort_request;
  bit stop_traffic;
  bit partner_busy;
  int partner_timeouts;

  // Ack and Nak DLLPs on their way back to the partner
  int       back_due[$];
  bit       back_nak[$];
  seq_num_t back_seq[$];

  // Every Ack and Nak taken, in order, as {nak, seq}
  logic [12:0] acknak_log[$];

  // Link TLPs in send order, and expected DLLP decodes
  link_tlp     sent_q[$];
  logic [31:0] expected_dllps[$];

  // Receiver reference
  link_tlp forward_q[$];
  dw_q_t   forward_words;
  bit      in_forward;
  int      nrs_abs;
  bit      prev_valid;
  seq_num_t prev_seq;
  bit      prev_good;
  int      fail_chain[$];
  int      last_id;
  bit      epoch_first;
  int      good_time[$];
  int      acked_abs;
  int      last_ack_abs;
  int      late_reported;
  bit      nak_abs_seen[int];
  int      bad_abs[$];

  // Counts
  int n_good;
  int n_bad;
  int n_null;
  int n_squash;
  int n_seen;
  int n_bad_tlp;
  int n_bad_dllp;
  int n_bad_dllp_sent;
  int n_dllp_sent;
  int n_acks;
  int n_naks;
  int n_sent;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  `include "gsw_dll_tb_report.svh"

  // --------------------------------------------------------------------------
  // Partner transmitter
  // --------------------------------------------------------------------------
  function automatic void partner_reset();
    p_nts      = 0;
    p_ackd     = -1;
    p_replay   = -1;
    p_progress = cycle;
    p_abs_id.delete();
    back_due.delete();
    back_nak.delete();
    back_seq.delete();
  endfunction

  function automatic void partner_acknak(input bit nak, input seq_num_t seq);
    int outstanding;
    int distance;
    int new_ackd;
    outstanding = p_nts - 1 - p_ackd;
    distance    = seq_mod(p_nts - 1 - int'(seq));
    if (distance > outstanding) begin
      fail($sformatf("%s %0d outside the partner window (NTS %0d, ACKD %0d)",
                     nak ? "Nak" : "Ack", seq, seq_of(p_nts), seq_of(p_ackd)));
      return;
    end
    new_ackd = p_nts - 1 - distance;
    if (new_ackd > p_ackd) begin
      p_ackd     = new_ackd;
      p_progress = cycle;
    end
    if (nak) begin
      p_replay   = (p_ackd + 1 <= p_nts - 1) ? p_ackd + 1 : -1;
      p_progress = cycle;
    end
  endfunction

  function automatic void partner_poll();
    while (back_due.size() > 0 && back_due[0] <= cycle) begin
      void'(back_due.pop_front());
      partner_acknak(back_nak.pop_front(), back_seq.pop_front());
    end
    if (p_ackd < p_nts - 1 && p_replay < 0 && cycle - p_progress > partner_timer) begin
      p_replay   = p_ackd + 1;
      p_progress = cycle;
      partner_timeouts++;
    end
  endfunction

  function automatic dw_q_t body_of(input int id);
    link_tlp body;
    while (unique_tlps.size() <= id) begin
      body       = new();
      body.id    = unique_tlps.size();
      body.words = make_tlp(body.id, max_payload);
      unique_tlps.push_back(body);
    end
    return unique_tlps[id].words;
  endfunction

  function automatic link_tlp partner_frame(input int abs_index, input bit bad);
    link_tlp     tlp;
    int          flip;
    logic [31:0] word;
    tlp           = new();
    tlp.abs_index = abs_index;
    tlp.id        = p_abs_id[abs_index];
    tlp.seq       = seq_of(abs_index);
    tlp.epoch     = epoch;
    tlp.words     = frame_tlp(tlp.seq, body_of(tlp.id), 1'b0);
    if (bad) begin
      tlp.bad = 1'b1;
      flip    = $urandom_range(1, tlp.words.size() - 1);
      word    = tlp.words[flip] ^ (32'h1 << $urandom_range(0, 31));
      tlp.words[flip] = word;
    end
    return tlp;
  endfunction

  function automatic link_tlp junk_nullified(input seq_num_t seq);
    link_tlp tlp;
    tlp           = new();
    tlp.id        = -1;
    tlp.seq       = seq;
    tlp.epoch     = epoch;
    tlp.nullified = 1'b1;
    tlp.words     = frame_tlp(seq, make_tlp(0, 8), 1'b1);
    return tlp;
  endfunction

  // Next TLP from the partner, or null when it has nothing to send
  function automatic link_tlp partner_next();
    int abs_index;
    if (p_replay >= 0 && p_replay <= p_ackd) begin
      p_replay = p_ackd + 1;
    end
    if (p_replay > p_nts - 1) begin
      p_replay = -1;
    end
    if (p_replay < 0 && p_ackd >= 0 && $urandom_range(0, 99) < pct_dup) begin
      abs_index = p_ackd - $urandom_range(0, (p_ackd < 40) ? p_ackd : 40);
      return partner_frame(abs_index, 1'b0);
    end
    if (p_replay >= 0) begin
      abs_index = p_replay;
      p_replay++;
      if (p_replay > p_nts - 1) begin
        p_replay = -1;
      end
    end else if (next_id < n_tlps && p_nts - 1 - p_ackd < partner_window) begin
      abs_index = p_nts;
      p_nts++;
      p_abs_id.push_back(next_id);
      next_id++;
    end else begin
      return null;
    end
    return partner_frame(abs_index, $urandom_range(0, 99) < pct_bad);
  endfunction

  // --------------------------------------------------------------------------
  // Beat driver
  // --------------------------------------------------------------------------
  function automatic void fill_dllps(inout phy_beat_t beat, input int first_free_lane);
    logic [31:0] body;
    bit          corrupt;
    if (dl_state == DL_INACTIVE) begin
      return;
    end
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      if (2 * slot < first_free_lane || $urandom_range(0, 99) >= pct_dllp) begin
        continue;
      end
      case ($urandom_range(0, 3))
        0:       body = acknak_body(1'b0, seq_num_t'($urandom_range(0, 4095)));
        1:       body = acknak_body(1'b1, seq_num_t'($urandom_range(0, 4095)));
        default: body = random_fc_body();
      endcase
      corrupt = $urandom_range(0, 99) < pct_bad_dllp;
      beat.valid                = 1'b1;
      beat.dllp_valid[slot]     = 1'b1;
      beat.data[2 * slot]       = body;
      beat.data[2 * slot + 1]   = {16'h0000, crc16_body(body) ^ (corrupt ? 16'h0400 : 16'h0000)};
      n_dllp_sent++;
      if (corrupt) begin
        n_bad_dllp_sent++;
      end else begin
        expected_dllps.push_back(body);
      end
    end
  endfunction

  // A beat lasts one cycle unless the driver sets the next one
  always @(posedge clk_i) begin
    phy_rx <= '0;
  end

  task automatic drive(input phy_beat_t beat, input int first_free_lane);
    @(negedge clk_i);
    partner_poll();
    fill_dllps(beat, first_free_lane);
    phy_rx = beat;
  endtask

  task automatic drive_idle();
    phy_beat_t beat;
    beat = '0;
    drive(beat, 0);
  endtask

  task automatic send_tlp(input link_tlp tlp);
    phy_beat_t beat;
    int        n_words;
    int        n_beats;
    n_words = tlp.words.size();
    n_beats = (n_words + LANES - 1) / LANES;
    if (dl_state == DL_INACTIVE) begin
      tlp.may_skip = 1'b1;
    end
    sent_q.push_back(tlp);
    n_sent++;
    for (int b = 0; b < n_beats; b++) begin
      if (b > 0 && (abort_request || b == cut_beats)) begin
        tlp.aborted = 1'b1;
        return;
      end
      if (b > 0) begin
        while ($urandom_range(0, 99) < pct_gap_inside) begin
          beat = '0;
          @(negedge clk_i);
          partner_poll();
          phy_rx = beat;
        end
      end
      beat           = '0;
      beat.valid     = 1'b1;
      beat.tlp_start = (b == 0);
      beat.tlp_end   = (b == n_beats - 1);
      beat.end_lane  = lane_t'((n_words - 1) % LANES);
      beat.nullify   = tlp.nullified && (b == n_beats - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        beat.data[lane] = (b * LANES + lane < n_words) ? tlp.words[b * LANES + lane] : $urandom();
      end
      if (b == clash_beat) beat.dllp_valid[clash_slot] = 1'b1;
      drive(beat, (b == n_beats - 1) ? (n_words - 1) % LANES + 1 : LANES);
    end
  endtask

  task automatic partner_run();
    link_tlp tlp;
    partner_busy = 1'b1;
    while (!stop_traffic) begin
      tlp = partner_next();
      if (tlp == null) begin
        drive_idle();
        continue;
      end
      if ($urandom_range(0, 99) < pct_null) begin
        send_tlp(junk_nullified(tlp.seq));
      end
      if ($urandom_range(0, 99) < pct_drop) begin
        drive_idle();
      end else begin
        send_tlp(tlp);
      end
      repeat ($urandom_range(0, max_idle)) drive_idle();
    end
    partner_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Receiver reference
  // --------------------------------------------------------------------------
  function automatic void model_reset();
    nrs_abs       = 0;
    prev_valid    = 1'b0;
    epoch_first   = 1'b1;
    fail_chain.delete();
    acked_abs     = -1;
    last_ack_abs  = -1;
    late_reported = -1;
    good_time.delete();
    nak_abs_seen.delete();
    bad_abs.delete();
  endfunction

  // A link TLP the DUT did not forward must be one it may drop
  function automatic void check_skip(input link_tlp tlp);
    if (trace) begin
      $display("[%0d] TLP %0d (bad %0b, nullified %0b) not forwarded", cycle, tlp.seq, tlp.bad,
               tlp.nullified);
    end
    if (tlp.may_skip || tlp.aborted || tlp.ignored || tlp.epoch != epoch) begin
      return;
    end
    if ((!prev_valid || prev_good) && tlp.seq == seq_of(nrs_abs)) begin
      fail($sformatf("TLP %0d equal to NEXT_RCV_SEQ was not forwarded", tlp.seq));
    end
  endfunction

  function automatic bit forwarded_from(input link_tlp seen, input link_tlp tlp);
    if (tlp.aborted) begin
      return seen.words.size() > 0 && seen.words[0] === tlp.words[0];
    end
    return same_words(seen.words, tlp.words);
  endfunction

  function automatic void check_verdict(input link_tlp seen, input end_status_e status);
    link_tlp     tlp;
    bit          found;
    bit          behind_failed;
    bit          behind_pending;
    end_status_e expected;

    found = 1'b0;
    while (sent_q.size() > 0) begin
      tlp = sent_q.pop_front();
      if (forwarded_from(seen, tlp)) begin
        found = 1'b1;
        break;
      end
      check_skip(tlp);
    end
    if (!found) begin
      fail("forwarded TLP differs from every TLP sent on the link");
      return;
    end
    if (tlp.may_skip) begin
      fail($sformatf("TLP %0d received in DL_Inactive was forwarded", tlp.seq));
    end
    if (tlp.ignored) begin
      fail($sformatf("TLP %0d started inside an open TLP was forwarded", tlp.seq));
    end
    if (seen.nullified != (tlp.nullified || tlp.aborted)) begin
      fail($sformatf("TLP %0d forwarded with nullify %0b", tlp.seq, seen.nullified));
    end

    if (trace) begin
      $display("[%0d] verdict %s for TLP %0d (bad %0b, nullified %0b), NEXT_RCV_SEQ %0d, previous %0d %0b",
               cycle, status.name(), tlp.seq, tlp.bad, tlp.nullified, seq_of(nrs_abs), prev_seq,
               prev_good);
    end
    // Accepted on the number a pass of a pending TLP would give
    behind_failed = 1'b0;
    foreach (fail_chain[i]) begin
      if (tlp.seq == seq_of(fail_chain[i] + 1)) begin
        behind_failed = 1'b1;
      end
    end
    behind_pending = prev_valid && prev_good && tlp.seq == prev_seq;
    if (tlp.seq != seq_of(nrs_abs) && !behind_failed && !behind_pending) begin
      fail($sformatf("TLP %0d forwarded with NEXT_RCV_SEQ %0d", tlp.seq, seq_of(nrs_abs)));
    end

    if (tlp.seq != seq_of(nrs_abs)) begin
      if (status == END_GOOD) begin
        fail($sformatf("TLP %0d behind a failed or duplicate TLP was delivered", tlp.seq));
      end
    end else begin
      if (tlp.nullified || tlp.aborted) begin
        expected = END_NULLIFIED;
      end else if (tlp.bad) begin
        expected = END_BAD;
      end else begin
        expected = END_GOOD;
      end
      if (status != expected) begin
        fail($sformatf("TLP %0d verdict %s, expected %s", tlp.seq, status.name(), expected.name()));
      end
    end

    case (status)
      END_GOOD: begin
        if (!(tlp.id == last_id + 1 || (epoch_first && tlp.id > last_id))) begin
          fail($sformatf("TLP id %0d delivered after id %0d", tlp.id, last_id));
        end
        last_id     = tlp.id;
        epoch_first = 1'b0;
        nrs_abs++;
        good_time.push_back(cycle);
        n_good++;
      end
      END_BAD: begin
        if (tlp.seq == seq_of(nrs_abs)) begin
          bad_abs.push_back(nrs_abs - 1);
        end
        n_bad++;
      end
      END_NULLIFIED: n_null++;
      END_SQUASHED:  n_squash++;
      default: fail($sformatf("verdict status %0d", status));
    endcase
    prev_valid = 1'b1;
    prev_seq   = tlp.seq;
    prev_good  = (status == END_GOOD);
    if (prev_good) begin
      fail_chain.delete();
    end else begin
      fail_chain.push_back(int'(tlp.seq));
    end
  endfunction

  function automatic void take_acknak(input bit nak, input seq_num_t seq);
    int distance;
    int abs_index;
    distance = seq_mod(nrs_abs - 1 - int'(seq));
    if (distance >= SEQ_HALF) begin
      distance -= SEQ_SPACE;
    end
    abs_index = nrs_abs - 1 - distance;
    if (distance < -2) begin
      fail($sformatf("%s %0d names a TLP not yet delivered (NEXT_RCV_SEQ %0d)",
                     nak ? "Nak" : "Ack", seq, seq_of(nrs_abs)));
    end
    if (abs_index < last_ack_abs) begin
      fail($sformatf("%s %0d goes back behind %0d", nak ? "Nak" : "Ack", seq, seq_of(last_ack_abs)));
    end
    if (!nak && abs_index < nrs_abs - 1 && cycle - good_time[nrs_abs - 1] > 8) begin
      fail($sformatf("Ack %0d taken while %0d was delivered long before", seq, seq_of(nrs_abs - 1)));
    end
    last_ack_abs = abs_index;
    acknak_log.push_back({nak, seq});
    if (abs_index > acked_abs) begin
      acked_abs = abs_index;
    end
    if (nak) begin
      if (nak_abs_seen.exists(abs_index)) begin
        fail($sformatf("second Nak %0d for one error", seq));
      end
      nak_abs_seen[abs_index] = 1'b1;
      n_naks++;
    end else begin
      n_acks++;
    end
    back_due.push_back(cycle + $urandom_range(rtt_min, rtt_max));
    if (back_due.size() > 1 && back_due[$] < back_due[$-1]) begin
      back_due[$] = back_due[$-1];
    end
    back_nak.push_back(nak);
    back_seq.push_back(seq);
  endfunction

  function automatic void check_dllp(input dllp_t decoded);
    logic [31:0] body;
    dllp_kind_e  kind;
    if (expected_dllps.size() == 0) begin
      fail("DLLP decoded that was not sent");
      return;
    end
    body = expected_dllps.pop_front();
    case (body[31:30])
      2'b01:   kind = DLLP_KIND_INITFC1;
      2'b11:   kind = DLLP_KIND_INITFC2;
      2'b10:   kind = DLLP_KIND_UPDATEFC;
      default: kind = (body[31:24] == 8'h10) ? DLLP_KIND_NAK : DLLP_KIND_ACK;
    endcase
    if (decoded.kind != kind) begin
      fail($sformatf("DLLP %08h decoded as kind %s", body, decoded.kind.name()));
    end else if (kind == DLLP_KIND_ACK || kind == DLLP_KIND_NAK) begin
      if (decoded.seq != body[11:0]) begin
        fail($sformatf("DLLP %08h decoded with seq %0d", body, decoded.seq));
      end
    end else if (decoded.cls != tlp_class_e'(body[29:28]) || decoded.vc != vc_id_t'(body[26:24]) ||
                 decoded.hdr_fc != body[21:14] || decoded.data_fc != body[11:0]) begin
      fail($sformatf("DLLP %08h decoded with fields %0d %0d %0d %0d", body, decoded.cls,
                     decoded.vc, decoded.hdr_fc, decoded.data_fc));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // The DUT takes taken_i only with its own valid
  logic ack_ready;

  always @(negedge clk_i) begin
    ack_ready <= ($urandom_range(0, 99) < ack_ready_pct);
  end

  assign acknak_taken = acknak_valid && ack_ready;

  always @(posedge clk_i or negedge rst_ni) begin
    int      last_lane;
    link_tlp seen;
    if (!rst_ni) begin
      in_forward = 1'b0;
      forward_words.delete();
      forward_q.delete();
    end else begin
      cycle++;

      // Verdict before this cycle's beat, so it must follow its eop
      if (verdict.valid) begin
        if (forward_q.size() == 0) begin
          fail("verdict without a forwarded TLP");
        end else begin
          check_verdict(forward_q.pop_front(), verdict.status);
        end
      end

      // Forwarded beats
      if (tlp_out.valid) begin
        if (tlp_out.sop) begin
          if (in_forward) begin
            fail("sop inside a forwarded TLP");
          end
          forward_words.delete();
          in_forward = 1'b1;
        end else if (!in_forward) begin
          fail("tlp_o beat outside a TLP");
        end
        last_lane = tlp_out.eop ? int'(tlp_out.eop_lane) : LANES - 1;
        for (int lane = 0; lane <= last_lane; lane++) begin
          forward_words.push_back(tlp_out.data[lane]);
        end
        if (tlp_out.eop) begin
          seen           = new();
          seen.words     = forward_words;
          seen.nullified = tlp_out.nullify;
          forward_q.push_back(seen);
          in_forward = 1'b0;
        end
      end

      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (dllp_out[slot].valid) begin
          check_dllp(dllp_out[slot]);
        end
      end

      if (acknak_valid && acknak_taken) begin
        take_acknak(acknak_nak, acknak_seq);
      end

      n_seen     += tlp_seen;
      n_bad_tlp  += bad_tlp;
      n_bad_dllp += bad_dllp;

      // Ack latency under the AckNak timer
      if (check_latency && acked_abs < nrs_abs - 1 && late_reported < acked_abs + 1 &&
          cycle - good_time[acked_abs + 1] > int'(acknak_limit) + ACK_SLACK) begin
        fail($sformatf("no Ack for TLP %0d within %0d cycles", seq_of(acked_abs + 1),
                       int'(acknak_limit) + ACK_SLACK));
        late_reported = acked_abs + 1;
      end
    end
  end

  // Trace of the DUT outputs
  always @(posedge clk_i) begin
    if (trace && (phy_rx.valid || tlp_out.valid || verdict.valid)) begin
      $display("[%0d] %s rx v%0b s%0b e%0b l%0d n%0b d%04b %08h | out v%0b s%0b e%0b l%0d n%0b %08h | verdict %0b %0d",
               cycle, dl_state.name(), phy_rx.valid, phy_rx.tlp_start, phy_rx.tlp_end,
               phy_rx.end_lane, phy_rx.nullify, phy_rx.dllp_valid, phy_rx.data[0], tlp_out.valid,
               tlp_out.sop, tlp_out.eop, tlp_out.eop_lane, tlp_out.nullify, tlp_out.data[0],
               verdict.valid, verdict.status);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni && (tlp_out.valid || verdict.valid || acknak_valid)) begin
      fail("output valid during reset");
    end
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) drive_idle();
  endtask

  task automatic start_link();
    phy_rx       = '0;
    dl_state     = DL_INACTIVE;
    rst_ni       = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    model_reset();
    partner_reset();
    repeat (2) @(negedge clk_i);
    dl_state = DL_INIT;
    repeat (4) @(negedge clk_i);
    dl_state = DL_ACTIVE;
  endtask

  // Directed tests send by index, with one id per index
  task automatic send_abs(input int abs_index, input bit bad);
    while (p_abs_id.size() <= abs_index) begin
      p_abs_id.push_back(next_id);
      next_id++;
    end
    if (p_nts <= abs_index) begin
      p_nts = abs_index + 1;
    end
    send_tlp(partner_frame(abs_index, bad));
  endtask

  task automatic expect_nak(input int nak_abs, input int bound);
    repeat (bound) begin
      if (nak_abs_seen.exists(nak_abs)) begin
        return;
      end
      drive_idle();
    end
    fail($sformatf("no Nak naming %0d", seq_of(nak_abs)));
  endtask

  task automatic expect_ack(input int ack_abs, input int bound);
    repeat (bound) begin
      if (last_ack_abs >= ack_abs) begin
        return;
      end
      drive_idle();
    end
    fail($sformatf("no Ack naming %0d", seq_of(ack_abs)));
  endtask

  task automatic run_random();
    int start;
    stop_traffic = 1'b0;
    start        = cycle;
    fork
      partner_run();
    join_none
    wait (last_id == n_tlps - 1 && p_ackd == p_nts - 1 && p_replay < 0);
    stop_traffic = 1'b1;
    wait (!partner_busy);
    wait_cycles(int'(acknak_limit) + 200);
    $display("random traffic: %0d TLPs in %0d cycles", n_tlps, cycle - start);
  endtask

  task automatic final_checks();
    pct_dllp = 0;
    wait_cycles(50);
    while (sent_q.size() > 0) begin
      check_skip(sent_q.pop_front());
    end
    if (forward_q.size() != 0 || in_forward) begin
      fail("forwarded TLP without a verdict");
    end
    if (expected_dllps.size() != 0) begin
      fail($sformatf("%0d DLLPs were not decoded", expected_dllps.size()));
    end
    foreach (bad_abs[i]) begin
      if (!nak_abs_seen.exists(bad_abs[i])) begin
        fail($sformatf("bad TLP after %0d got no Nak", seq_of(bad_abs[i])));
      end
    end
    if (acked_abs > nrs_abs - 1) begin
      fail("Ack names a TLP that was never delivered");
    end
    if (n_bad_tlp < n_bad) begin
      fail($sformatf("bad_tlp_o %0d times for %0d bad TLPs", n_bad_tlp, n_bad));
    end
    if (n_bad_dllp == 0 && n_bad_dllp_sent != 0 || n_bad_dllp > n_bad_dllp_sent) begin
      fail($sformatf("bad_dllp_o %0d times for %0d bad DLLPs", n_bad_dllp, n_bad_dllp_sent));
    end
    if (n_seen < n_good || n_seen > n_sent - n_bad) begin
      fail($sformatf("tlp_seen_o %0d times for %0d good TLPs", n_seen, n_good));
    end
    $display("sent %0d, good %0d, bad %0d, nullified %0d, squashed %0d, acks %0d, naks %0d",
             n_sent, n_good, n_bad, n_null, n_squash, n_acks, n_naks);
    $display("DLLPs %0d (%0d bad), partner timeouts %0d", n_dllp_sent, n_bad_dllp_sent,
             partner_timeouts);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Clean traffic with coalesced, timely Acks and no Nak
  task automatic test_basic();
    acknak_limit  = 16'd100;
    check_latency = 1'b1;
    start_link();
    run_random();
    if (n_naks != 0 || n_bad_tlp != 0 || n_bad_dllp != 0) begin
      fail("error reported on clean traffic");
    end
    if (2 * n_acks > n_good) begin
      fail($sformatf("%0d Acks for %0d TLPs are not coalesced", n_acks, n_good));
    end
  endtask

  task automatic test_ack_timer();
    acknak_limit   = 16'd12;
    check_latency  = 1'b1;
    max_idle       = 40;
    partner_window = 8;
    start_link();
    run_random();
  endtask

  // The request waits long and must hold the newest Ack
  task automatic test_ack_hold();
    acknak_limit  = 16'd10;
    ack_ready_pct = 4;
    start_link();
    run_random();
  endtask

  task automatic test_errors();
    acknak_limit   = 16'd60;
    pct_bad        = 6;
    pct_drop       = 4;
    pct_null       = 4;
    pct_dup        = 4;
    pct_bad_dllp   = 5;
    ack_ready_pct  = 60;
    partner_timer  = 600;
    start_link();
    run_random();
  endtask

  // Sequence numbers wrap twice under light errors
  task automatic test_seq_wrap();
    acknak_limit   = 16'd40;
    n_tlps         = 9000;
    max_payload    = 0;
    max_idle       = 0;
    pct_gap_inside = 0;
    pct_bad        = 1;
    pct_dup        = 1;
    partner_window = 256;
    partner_timer  = 400;
    start_link();
    run_random();
  endtask

  // A TLP right behind a failed one is squashed
  task automatic test_squash();
    int base_naks;
    acknak_limit   = 16'd30;
    pct_gap_inside = 0;
    start_link();
    for (int i = 0; i < 5; i++) send_abs(i, 1'b0);
    send_abs(5, 1'b1);
    send_abs(6, 1'b0);
    send_abs(7, 1'b0);
    expect_nak(4, 200);
    wait_cycles(20);
    if (n_squash == 0) begin
      fail("TLP behind a bad TLP was not squashed");
    end
    for (int i = 5; i < 10; i++) send_abs(i, 1'b0);
    expect_ack(9, 300);

    // Nullified TLP right before its own sequence number is reused
    send_tlp(junk_nullified(seq_of(10)));
    send_abs(10, 1'b0);
    send_abs(11, 1'b0);
    wait_cycles(40);
    if (last_id != p_abs_id[11]) begin
      fail("TLP after a nullified TLP of the same sequence number was lost");
    end

    // Bad TLP followed by two back to back, then replay
    base_naks = n_naks;
    send_abs(12, 1'b1);
    send_abs(13, 1'b0);
    send_abs(14, 1'b0);
    expect_nak(11, 200);
    for (int i = 12; i < 15; i++) send_abs(i, 1'b0);
    expect_ack(14, 300);
    if (n_naks != base_naks + 1) begin
      fail($sformatf("%0d Naks for one error", n_naks - base_naks));
    end
  endtask

  // One Nak per error, held while NAK_SCHEDULED
  task automatic test_nak_once();
    acknak_limit   = 16'd30;
    pct_gap_inside = 0;
    start_link();
    for (int i = 0; i < 5; i++) send_abs(i, 1'b0);
    send_abs(5, 1'b1);
    wait_cycles(10);
    send_abs(6, 1'b0);
    send_abs(7, 1'b0);
    expect_nak(4, 200);
    send_abs(5, 1'b1);
    send_abs(7, 1'b0);
    wait_cycles(150);
    if (n_naks != 1) begin
      fail($sformatf("%0d Naks while NAK_SCHEDULED", n_naks));
    end
    send_abs(5, 1'b0);
    wait_cycles(5);
    send_abs(7, 1'b0);
    expect_nak(5, 200);
    send_abs(6, 1'b0);
    send_abs(7, 1'b0);
    expect_ack(7, 300);
    if (n_naks != 2) begin
      fail($sformatf("%0d Naks for two errors", n_naks));
    end
  endtask

  // Duplicates are acknowledged, including one exactly half the field back
  task automatic test_duplicate();
    int naks;
    acknak_limit   = 16'd20;
    pct_gap_inside = 0;
    max_payload    = 0;
    start_link();
    for (int i = 0; i < 10; i++) send_abs(i, 1'b0);
    expect_ack(9, 300);
    wait_cycles(50);
    last_ack_abs = -1;
    send_abs(5, 1'b0);
    expect_ack(9, int'(acknak_limit) + ACK_SLACK + 20);

    for (int i = 10; i < 2060; i++) send_abs(i, 1'b0);
    expect_ack(2059, 300);
    wait_cycles(50);
    naks = n_naks;
    last_ack_abs = -1;
    send_abs(12, 1'b0);
    expect_ack(2059, int'(acknak_limit) + ACK_SLACK + 20);
    if (n_naks != naks) begin
      fail("duplicate exactly half the field back was answered by a Nak");
    end

    send_abs(11, 1'b0);
    expect_nak(2059, 200);
    send_abs(2060, 1'b0);
    expect_ack(2060, 300);
  endtask

  // Link down in mid TLP, then a fresh sequence
  task automatic test_link_down();
    acknak_limit   = 16'd30;
    pct_gap_inside = 0;
    max_payload    = 64;
    start_link();
    for (int i = 0; i < 8; i++) send_abs(i, 1'b0);
    expect_ack(7, 300);
    void'(body_of(next_id + 5));
    unique_tlps[next_id].words = make_tlp(next_id, 64, 40);
    fork
      begin
        send_abs(8, 1'b0);
      end
      begin
        repeat (4) @(negedge clk_i);
        abort_request = 1'b1;
        dl_state      = DL_INACTIVE;
      end
    join
    abort_request = 1'b0;
    wait_cycles(60);
    if (n_null == 0) begin
      fail("TLP cut by link down was not ended with nullify");
    end
    send_abs(9, 1'b0);
    wait_cycles(60);
    while (sent_q.size() > 0) begin
      check_skip(sent_q.pop_front());
    end
    epoch++;
    model_reset();
    partner_reset();
    dl_state = DL_INIT;
    for (int i = 0; i < 6; i++) send_abs(i, 1'b0);
    @(negedge clk_i);
    dl_state = DL_ACTIVE;
    for (int i = 6; i < 12; i++) send_abs(i, 1'b0);
    expect_ack(11, 300);

    // Reset in mid TLP, then traffic in the first cycle after it
    void'(body_of(next_id + 5));
    unique_tlps[next_id].words = make_tlp(next_id, 64, 40);
    fork
      send_abs(12, 1'b0);
      begin
        repeat (3) @(negedge clk_i);
        abort_request = 1'b1;
        rst_ni        = 1'b0;
      end
    join
    abort_request = 1'b0;
    repeat (3) @(negedge clk_i);
    sent_q.delete();
    expected_dllps.delete();
    epoch++;
    model_reset();
    partner_reset();
    rst_ni = 1'b1;
    for (int i = 0; i < 10; i++) send_abs(i, 1'b0);
    expect_ack(9, 300);
  endtask


  // Directed traffic without idle beats inside TLPs
  task automatic start_directed(input logic [15:0] limit);
    acknak_limit   = limit;
    pct_gap_inside = 0;
    start_link();
  endtask

  // A start inside an open TLP nullifies the open one and hides the new one
  task automatic nested_round(input int first, input int inner_payload);
    link_tlp inner;
    void'(body_of(next_id + 2));
    unique_tlps[next_id].words     = make_tlp(next_id, 64, 40);
    unique_tlps[next_id + 1].words = make_tlp(next_id + 1, inner_payload);
    cut_beats = 2;
    send_abs(first, 1'b0);
    cut_beats = 0;
    if (!sent_q[$].aborted) begin
      fail($sformatf("TLP %0d was not cut", first));
    end
    inner         = partner_frame(first + 1, 1'b0);
    inner.ignored = 1'b1;
    send_tlp(inner);
    wait_cycles(40);
    if (last_id == p_abs_id[first] || last_id == p_abs_id[first + 1]) begin
      fail($sformatf("TLP %0d or %0d delivered across the nested start", first, first + 1));
    end

    // The partner replays both, and reception goes on
    for (int i = first; i < first + 3; i++) send_abs(i, 1'b0);
    expect_ack(first + 2, 300);
    if (last_id != p_abs_id[first + 2]) begin
      fail($sformatf("replay of %0d to %0d after the nested start was not delivered", first,
                     first + 2));
    end
  endtask

  task automatic test_nested_start();
    start_directed(16'd30);
    for (int i = 0; i < 5; i++) send_abs(i, 1'b0);
    expect_ack(4, 300);
    nested_round(5, 32);
    nested_round(8, 0);
    if (n_null < 2) begin
      fail($sformatf("%0d TLPs nullified for two nested starts", n_null));
    end
  endtask

  // Slot marked valid on TLP lanes: ignored, and the TLP is received intact
  task automatic clash_round(input int index, input int beat, input int slot);
    int id;
    int lane;
    id = next_id;
    void'(body_of(id));
    unique_tlps[id].words = make_tlp(id, 14, 14);

    // The clashing lanes hold a well-formed Ack, which must not be decoded
    lane = beat * LANES + 2 * slot - 1;
    if (lane >= 3 && lane + 1 < unique_tlps[id].words.size()) begin
      unique_tlps[id].words[lane]     = acknak_body(1'b0, seq_of(index));
      unique_tlps[id].words[lane + 1] = {16'h0000, crc16_body(acknak_body(1'b0, seq_of(index)))};
    end
    clash_beat = beat;
    clash_slot = slot;
    pct_dllp   = 100;
    send_abs(index, 1'b0);
    clash_beat = -1;
    pct_dllp   = 0;
    wait_cycles(30);
    if (last_id != id) begin
      fail($sformatf("TLP %0d with a clashing slot %0d in beat %0d was not delivered", index,
                     slot, beat));
    end
  endtask

  task automatic test_dllp_clash();
    pct_dllp = 0;
    start_directed(16'd30);
    for (int i = 0; i < 3; i++) send_abs(i, 1'b0);
    clash_round(3, 0, 0);
    clash_round(4, 1, 2);
    clash_round(5, 1, 3);
    clash_round(6, 2, 1);
    expect_ack(6, 300);
    if (n_bad_dllp != 0) begin
      fail($sformatf("bad_dllp_o %0d times for slots marked on TLP lanes", n_bad_dllp));
    end
  endtask

  // A Nak waiting on the transmitter replaces the Ack before it and is sent
  // ahead of the Ack that a later good TLP schedules
  task automatic test_nak_over_ack();
    int naks;
    start_directed(16'd20);
    for (int i = 0; i < 3; i++) send_abs(i, 1'b0);
    expect_ack(2, 300);

    ack_ready_pct = 0;
    wait_cycles(2);
    acknak_log.delete();
    send_abs(3, 1'b0);
    send_abs(4, 1'b0);
    wait_cycles(int'(acknak_limit) + 20);
    if (!acknak_valid || acknak_nak) begin
      fail("no Ack waiting for the transmitter");
    end
    send_abs(5, 1'b1);
    wait_cycles(20);
    if (!acknak_valid || !acknak_nak || acknak_seq != seq_of(4)) begin
      fail($sformatf("request %0b %0b %0d waits instead of Nak 4", acknak_valid, acknak_nak,
                     acknak_seq));
    end
    send_abs(5, 1'b0);
    send_abs(6, 1'b0);
    wait_cycles(int'(acknak_limit) + 20);

    ack_ready_pct = 100;
    wait_cycles(40);

    // The Nak is taken first and alone. It is sent after 5 and 6 have
    // passed, so it names 6, and so does any Ack behind it.
    naks = 0;
    foreach (acknak_log[i]) naks += acknak_log[i][12];
    if (acknak_log.size() == 0 || acknak_log[0] != {1'b1, seq_of(6)} || naks != 1) begin
      fail($sformatf("Acks and Naks taken %p, expected Nak 6 first and no other Nak",
                     acknak_log));
    end
    foreach (acknak_log[i]) begin
      if (acknak_log[i][11:0] != seq_of(6)) begin
        fail($sformatf("Ack or Nak %0d names %0d, expected 6", i, acknak_log[i][11:0]));
      end
    end
    bad_abs.delete();
    send_abs(7, 1'b0);
    expect_ack(7, 300);
  endtask

  initial begin
    phy_rx       = '0;
    dl_state     = DL_INACTIVE;
    acknak_limit = 16'd100;
    last_id      = -1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "rx_basic";
    end
    void'($value$plusargs("TLPS=%d", n_tlps));
    trace = $test$plusargs("TRACE");
    case (test_name)
      "rx_basic":     `GSW_TEST(test_basic())
      "rx_ack_timer": `GSW_TEST(test_ack_timer())
      "rx_ack_hold":  `GSW_TEST(test_ack_hold())
      "rx_errors":    `GSW_TEST(test_errors())
      "rx_seq_wrap":  `GSW_TEST(test_seq_wrap())
      "rx_squash":    `GSW_TEST(test_squash())
      "rx_nak_once":  `GSW_TEST(test_nak_once())
      "rx_duplicate": `GSW_TEST(test_duplicate())
      "rx_link_down": `GSW_TEST(test_link_down())
      "rx_nested_start": `GSW_TEST(test_nested_start())
      "rx_dllp_clash": `GSW_TEST(test_dllp_clash())
      "rx_nak_over_ack": `GSW_TEST(test_nak_over_ack())
      default:        fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    report_verdict();
  end

endmodule

// ============================================================================
// tb_dll_tx.sv : transmit data link layer unit testbench
// ============================================================================

`include "gsw_test_call.svh"

module tb_dll_tx;

  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
  import gsw_dll_tb_pkg::*;

  // Cycles the DUT may take to act on a received Ack or Nak
  localparam int SLACK         = 16;
  localparam int WATCHDOG_MAX  = 400000;
  localparam int ACKNAK_BOUND  = 120;
  localparam int URGENT_BOUND  = 120;
  localparam int ROUTINE_BOUND = 2000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk_i  = 1'b0;
  logic rst_ni = 1'b0;

  always #1.111 clk_i = ~clk_i;

  phy_beat_t              phy_tx;
  logic                   phy_ready;
  dl_state_e              dl_state;
  tlp_beat_t              tlp_in;
  logic                   tlp_ready;
  logic                   acknak_valid;
  logic                   acknak_nak;
  seq_num_t               acknak_seq;
  logic                   acknak_taken;
  dllp_t [DLLP_SLOTS-1:0] dllp_in;
  logic                   fc_valid;
  logic                   fc_urgent;
  dword_t                 fc_body;
  logic                   fc_taken;
  logic [15:0]            replay_limit;
  logic                   retrain_req;
  logic                   replay_timeout;
  logic                   replay_rollover;
  logic                   dl_protocol;
  logic                   replay_event;
  logic                   nak_rx;
  logic                   nak_tx;
  logic                   tlp_sent;

  gsw_dl_tx u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .phy_tx_o          (phy_tx),
    .phy_tx_ready_i    (phy_ready),
    .dl_state_i        (dl_state),
    .start_ok_i        (dl_state == DL_ACTIVE),
    .start_waiting_o   (),
    .tlp_i             (tlp_in),
    .tlp_ready_o       (tlp_ready),
    .acknak_valid_i    (acknak_valid),
    .acknak_nak_i      (acknak_nak),
    .acknak_seq_i      (acknak_seq),
    .acknak_taken_o    (acknak_taken),
    .dllp_i            (dllp_in),
    .fc_dllp_valid_i   (fc_valid),
    .fc_dllp_urgent_i  (fc_urgent),
    .fc_dllp_body_i    (fc_body),
    .fc_dllp_taken_o   (fc_taken),
    .replay_limit_i    (replay_limit),
    .retrain_req_o     (retrain_req),
    .replay_timeout_o  (replay_timeout),
    .replay_rollover_o (replay_rollover),
    .dl_protocol_o     (dl_protocol),
    .replay_o          (replay_event),
    .nak_rx_o          (nak_rx),
    .nak_tx_o          (nak_tx),
    .tlp_sent_o        (tlp_sent)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  string test_name;
  int    n_tlps       = 400;
  int    max_payload  = 32;
  int    pct_null     = 0;
  int    pct_ready    = 55;
  int    tl_max_idle  = 3;
  int    pct_corrupt  = 0;
  int    pct_ack_drop = 0;
  int    ack_gap      = 24;
  int    rtt_min      = 30;
  int    rtt_max      = 120;
  int    acknak_rate  = 20;
  int    fc_rate      = 20;
  int    pct_urgent   = 30;
  int    pct_noise    = 10;
  bit    auto_ack     = 1'b1;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------
  int cycle;
  int errors;
  bit trace;

  // Transaction layer side
  link_tlp tl_order[$];
  link_tlp tl_abs[$];
  int      tl_offered;
  int      tl_target;
  bit      tl_busy;
  bit      req_stop;

  // Link monitor
  bit    w_in_tlp;
  dw_q_t w_words;
  int    w_abs;
  bit    w_new;
  int    max_seen;
  int    new_ptr;
  int    last_start_abs;
  bit    last_start_null;
  int    n_starts;
  int    inactive_cycles;
  int    last_end_cycle;

  // Acknowledgement state as the DUT has been told it
  int ackd;
  int hist_time[$];
  int hist_value[$];
  bit nak_watch;
  int nak_time;

  // Partner receiver
  int r_nrs;
  bit r_nak_scheduled;
  bit r_ack_pending;
  int r_last_ack;

  // Ack and Nak DLLPs on their way to the DUT
  int       pipe_due[$];
  bit       pipe_nak[$];
  seq_num_t pipe_seq[$];

  // DLLP requests taken by the DUT
  bit          exp_acknak_nak[$];
  seq_num_t    exp_acknak_seq[$];
  logic [31:0] exp_fc[$];
  bit          acknak_took;
  bit          fc_took;
  int          acknak_wait;
  int          fc_wait;

  // Counts
  int n_wire;
  int n_new;
  int n_jumps;
  int n_nak_wire;
  int n_protocol_expected;
  int n_protocol;
  int n_rollover;
  int n_retrain;
  int n_timeout;
  int n_replay_out;
  int n_nak_rx;
  int n_nak_tx;
  int n_tlp_sent;
  int n_naks_given;
  int n_naks_accepted;
  logic rollover_q;
  logic retrain_q;
  logic timeout_q;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  `include "gsw_dll_tb_report.svh"

  // --------------------------------------------------------------------------
  // Transaction layer driver
  // --------------------------------------------------------------------------
  task automatic tl_send(input link_tlp tlp);
    tlp_beat_t beat;
    int        n_dws;
    int        n_beats;
    int        position;
    n_dws   = tlp.words.size();
    n_beats = n_dws / LANES + 1;
    for (int b = 0; b < n_beats; b++) begin
      @(negedge clk_i);
      beat          = '0;
      beat.valid    = 1'b1;
      beat.sop      = (b == 0);
      beat.eop      = (b == n_beats - 1);
      beat.eop_lane = lane_t'(n_dws % LANES);
      beat.nullify  = tlp.nullified && (b == n_beats - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        position = b * LANES + lane;
        if (position == 0) begin
          beat.data[lane] = '0;
        end else if (position <= n_dws) begin
          beat.data[lane] = tlp.words[position - 1];
        end else begin
          beat.data[lane] = $urandom();
        end
      end
      tlp_in = beat;
      do begin
        @(posedge clk_i);
      end while (!tlp_ready);
      if (b == 0) begin
        tl_order.push_back(tlp);
        if (!tlp.nullified) begin
          tlp.abs_index = tl_abs.size();
          tl_abs.push_back(tlp);
        end
      end
    end
    @(negedge clk_i);
    tlp_in = '0;
  endtask

  task automatic tl_run();
    link_tlp tlp;
    tl_busy = 1'b1;
    while (tl_offered < tl_target) begin
      tlp           = new();
      tlp.id        = tl_offered;
      tlp.words     = make_tlp(tl_offered, max_payload);
      tlp.nullified = ($urandom_range(0, 99) < pct_null);
      tl_send(tlp);
      tl_offered++;
      repeat ($urandom_range(0, tl_max_idle)) @(negedge clk_i);
    end
    tl_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Partner receiver and its DLLPs
  // --------------------------------------------------------------------------
  function automatic void pipe_push(input bit nak, input seq_num_t seq, input int delay);
    int due;
    due = cycle + delay;
    if (pipe_due.size() > 0 && due < pipe_due[$]) begin
      due = pipe_due[$];
    end
    pipe_due.push_back(due);
    pipe_nak.push_back(nak);
    pipe_seq.push_back(seq);
  endfunction

  function automatic void inject(input bit nak, input seq_num_t seq);
    pipe_push(nak, seq, 0);
  endfunction

  function automatic void partner_nak();
    if (!r_nak_scheduled) begin
      r_nak_scheduled = 1'b1;
      if (auto_ack) begin
        pipe_push(1'b1, seq_of(r_nrs - 1), $urandom_range(rtt_min, rtt_max));
      end
    end
  endfunction

  function automatic void partner_receive(input int abs_index, input seq_num_t seq);
    if ($urandom_range(0, 99) < pct_corrupt) begin
      partner_nak();
    end else if (seq == seq_of(r_nrs)) begin
      if (abs_index != r_nrs) begin
        fail($sformatf("partner received TLP %0d in place of %0d", abs_index, r_nrs));
      end
      r_nrs++;
      r_nak_scheduled = 1'b0;
      r_ack_pending   = 1'b1;
    end else if (seq_mod(r_nrs - 1 - int'(seq)) < SEQ_HALF) begin
      r_ack_pending = 1'b1;
    end else begin
      partner_nak();
    end
  endfunction

  function automatic dllp_t acknak_dllp(input bit nak, input seq_num_t seq);
    dllp_t dllp;
    dllp       = '0;
    dllp.valid = 1'b1;
    dllp.kind  = nak ? DLLP_KIND_NAK : DLLP_KIND_ACK;
    dllp.seq   = seq;
    return dllp;
  endfunction

  function automatic dllp_t noise_dllp();
    dllp_t dllp;
    dllp         = '0;
    dllp.valid   = 1'b1;
    dllp.kind    = DLLP_KIND_UPDATEFC;
    dllp.cls     = tlp_class_e'($urandom_range(0, 2));
    dllp.vc      = vc_id_t'($urandom_range(0, 1));
    dllp.hdr_fc  = hdr_credit_t'($urandom());
    dllp.data_fc = data_credit_t'($urandom());
    dllp.seq     = dllp.data_fc;
    return dllp;
  endfunction

  always @(negedge clk_i) begin
    int slot;
    phy_ready <= ($urandom_range(0, 99) < pct_ready);

    if (auto_ack && r_ack_pending && cycle - r_last_ack >= ack_gap) begin
      r_ack_pending = 1'b0;
      r_last_ack    = cycle;
      if ($urandom_range(0, 99) >= pct_ack_drop) begin
        pipe_push(1'b0, seq_of(r_nrs - 1), $urandom_range(rtt_min, rtt_max));
      end
    end

    dllp_in = '0;
    slot    = $urandom_range(0, DLLP_SLOTS - 1);
    if (pipe_due.size() > 0 && pipe_due[0] <= cycle) begin
      void'(pipe_due.pop_front());
      dllp_in[slot] = acknak_dllp(pipe_nak.pop_front(), pipe_seq.pop_front());
    end
    for (int other = 0; other < DLLP_SLOTS; other++) begin
      if (!dllp_in[other].valid && $urandom_range(0, 99) < pct_noise) begin
        dllp_in[other] = noise_dllp();
      end
    end
  end

  // --------------------------------------------------------------------------
  // DLLP request drivers
  // --------------------------------------------------------------------------
  always @(negedge clk_i) begin
    if (acknak_took) begin
      acknak_valid = 1'b0;
      acknak_took  = 1'b0;
    end
    if (!acknak_valid && !req_stop && dl_state == DL_ACTIVE && rst_ni &&
        $urandom_range(0, 999) < acknak_rate) begin
      acknak_valid = 1'b1;
      acknak_nak   = ($urandom_range(0, 3) == 0);
      acknak_seq   = seq_num_t'($urandom());
    end else if (acknak_valid && $urandom_range(0, 99) < 5) begin
      acknak_seq = acknak_seq + 1'b1;
    end

    if (fc_took) begin
      fc_valid = 1'b0;
      fc_took  = 1'b0;
    end
    if (!fc_valid && !req_stop && dl_state != DL_INACTIVE && rst_ni &&
        $urandom_range(0, 999) < fc_rate) begin
      fc_valid  = 1'b1;
      fc_urgent = ($urandom_range(0, 99) < pct_urgent);
      fc_body   = random_fc_body();
    end
  end

  // --------------------------------------------------------------------------
  // Acknowledgement model of the DUT
  // --------------------------------------------------------------------------
  function automatic int ackd_at(input int when);
    int value;
    value = -1;
    foreach (hist_time[i]) begin
      if (hist_time[i] <= when) begin
        value = hist_value[i];
      end
    end
    return value;
  endfunction

  // A replay may begin at the first unacknowledged TLP of any cycle since
  // the given one
  function automatic bit restart_ok(input int abs_index, input int from);
    if (abs_index == ackd_at(from) + 1) begin
      return 1'b1;
    end
    foreach (hist_time[i]) begin
      if (hist_time[i] > from && abs_index == hist_value[i] + 1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void dut_acknak(input bit nak, input seq_num_t seq);
    int distance;
    int outstanding;
    int value;
    if (trace) begin
      $display("[%0d] %s %0d received", cycle, nak ? "Nak" : "Ack", seq);
    end
    if (nak) begin
      n_naks_given++;
    end
    distance    = seq_mod(max_seen - int'(seq));
    outstanding = max_seen - ackd;
    if (distance > outstanding) begin
      n_protocol_expected++;
      return;
    end
    value = max_seen - distance;
    if (value > ackd) begin
      ackd = value;
      hist_time.push_back(cycle);
      hist_value.push_back(ackd);
    end
    if (nak) begin
      n_naks_accepted++;
      nak_watch = 1'b1;
      nak_time  = cycle;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Link monitor
  // --------------------------------------------------------------------------
  function automatic void start_check(input logic [31:0] seq_dw);
    seq_num_t seq;
    int       abs_index;
    bit       follows;
    seq = seq_dw[11:0];
    if (seq_dw[31:12] != 0) begin
      fail($sformatf("sequence DW %08h", seq_dw));
    end
    if (seq == seq_of(max_seen + 1)) begin
      abs_index = max_seen + 1;
      w_new     = 1'b1;
    end else begin
      abs_index = max_seen - seq_mod(max_seen - int'(seq));
      w_new     = 1'b0;
      if (abs_index <= ackd_at(cycle - SLACK)) begin
        fail($sformatf("TLP %0d sent again after it was acknowledged", seq));
      end
    end

    follows = (abs_index == last_start_abs + 1) || (last_start_null && abs_index == last_start_abs);
    if (!follows) begin
      n_jumps++;
      if (!restart_ok(abs_index, cycle - SLACK)) begin
        fail($sformatf("TLP %0d started after %0d: neither the next TLP nor a replay start",
                       seq, seq_of(last_start_abs)));
      end
    end

    if (nak_watch) begin
      if (restart_ok(abs_index, nak_time)) begin
        nak_watch = 1'b0;
      end else if (cycle - nak_time > SLACK) begin
        fail($sformatf("TLP %0d started but the replay after the Nak did not", seq));
        nak_watch = 1'b0;
      end
    end

    if (trace) begin
      $display("[%0d] TLP %0d starts%s", cycle, seq, w_new ? "" : " (replay)");
    end
    w_abs           = abs_index;
    last_start_abs  = abs_index;
    last_start_null = 1'b0;
    n_starts++;
  endfunction

  function automatic void end_check(input bit nullify);
    dw_q_t       body;
    dw_q_t       covered;
    logic [31:0] crc;
    link_tlp     expected;
    n_wire++;
    last_end_cycle = cycle;
    if (w_words.size() < 5) begin
      fail($sformatf("TLP of %0d DWs on the link", w_words.size()));
      return;
    end
    covered = w_words[0:w_words.size()-2];
    body    = w_words[1:w_words.size()-2];
    crc     = lcrc_register(covered);
    if (w_words[$] !== (nullify ? crc : ~crc)) begin
      fail($sformatf("TLP %0d LCRC %08h, expected %08h", seq_of(w_abs), w_words[$],
                     nullify ? crc : ~crc));
    end

    if (w_new) begin
      // A nullified TLP that never started may be dropped
      while (new_ptr < tl_order.size() && tl_order[new_ptr].nullified && !nullify &&
             !same_words(body, tl_order[new_ptr].words)) begin
        new_ptr++;
      end
      if (new_ptr >= tl_order.size()) begin
        fail($sformatf("TLP %0d on the link was never given to the DUT", seq_of(w_abs)));
        return;
      end
      expected = tl_order[new_ptr];
      new_ptr++;
      if (expected.nullified != nullify) begin
        fail($sformatf("TLP %0d sent with nullify %0b", seq_of(w_abs), nullify));
      end
      if (!same_words(body, expected.words)) begin
        fail($sformatf("TLP %0d content differs from TLP id %0d", seq_of(w_abs), expected.id));
      end
      if (!nullify) begin
        max_seen = w_abs;
        n_new++;
      end else begin
        last_start_null = 1'b1;
      end
    end else begin
      if (nullify) begin
        fail($sformatf("replayed TLP %0d nullified", seq_of(w_abs)));
      end
      if (w_abs < 0 || w_abs >= tl_abs.size() || !same_words(body, tl_abs[w_abs].words)) begin
        fail($sformatf("replayed TLP %0d content differs", seq_of(w_abs)));
      end
    end

    if (!nullify) begin
      partner_receive(w_abs, seq_of(w_abs));
    end
  endfunction

  function automatic void wire_dllp(input logic [31:0] body, input logic [31:0] crc_lane);
    if (crc_lane !== {16'h0000, crc16_body(body)}) begin
      fail($sformatf("DLLP %08h with CRC lane %08h", body, crc_lane));
    end
    if (body[31:24] == 8'h00 || body[31:24] == 8'h10) begin
      if (body[31:24] == 8'h10) begin
        n_nak_wire++;
      end
      if (exp_acknak_nak.size() == 0) begin
        fail($sformatf("Ack or Nak %08h sent but never requested", body));
      end else begin
        if (body !== acknak_body(exp_acknak_nak[0], exp_acknak_seq[0])) begin
          fail($sformatf("DLLP %08h sent for request %08h", body,
                         acknak_body(exp_acknak_nak[0], exp_acknak_seq[0])));
        end
        void'(exp_acknak_nak.pop_front());
        void'(exp_acknak_seq.pop_front());
      end
    end else if (exp_fc.size() == 0) begin
      fail($sformatf("DLLP %08h sent but never requested", body));
    end else begin
      if (body !== exp_fc[0]) begin
        fail($sformatf("DLLP %08h sent for request %08h", body, exp_fc[0]));
      end
      void'(exp_fc.pop_front());
    end
  endfunction

  function automatic void wire_beat(input phy_beat_t beat);
    int tlp_last;
    tlp_last = -1;
    if (beat.tlp_start) begin
      if (w_in_tlp) begin
        fail("TLP starts inside a TLP");
      end
      if (inactive_cycles > 2) begin
        fail("TLP sent outside DL_Active");
      end
      w_in_tlp = 1'b1;
      w_words.delete();
      start_check(beat.data[0]);
    end
    if (w_in_tlp) begin
      tlp_last = beat.tlp_end ? int'(beat.end_lane) : LANES - 1;
      for (int lane = 0; lane <= tlp_last; lane++) begin
        w_words.push_back(beat.data[lane]);
      end
    end else if (beat.tlp_end) begin
      fail("tlp_end outside a TLP");
    end
    for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
      if (beat.dllp_valid[slot]) begin
        if (2 * slot <= tlp_last) begin
          fail($sformatf("DLLP in slot %0d over TLP lane %0d", slot, tlp_last));
        end
        wire_dllp(beat.data[2 * slot], beat.data[2 * slot + 1]);
      end
    end
    if (w_in_tlp && beat.tlp_end) begin
      w_in_tlp = 1'b0;
      end_check(beat.nullify);
    end
  endfunction

  // True in the cycle a request is first taken
  function automatic bit watch_request(input logic valid, input logic taken, input int bound,
                                       input string taken_name, input string request_name,
                                       inout bit took, inout int waited);
    bit first;
    if (taken && !valid) begin
      fail($sformatf("%s without a request", taken_name));
    end
    first = valid && taken && !took;
    if (first) begin
      took = 1'b1;
    end
    waited = (valid && !taken) ? waited + 1 : 0;
    if (waited == bound) begin
      fail($sformatf("%s request waited too long", request_name));
    end
    return first;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (phy_tx.valid) begin
        fail("PHY beat valid during reset");
      end
    end else begin
      cycle++;
      inactive_cycles = (dl_state == DL_ACTIVE) ? 0 : inactive_cycles + 1;

      if (w_in_tlp && !phy_tx.valid && dl_state == DL_ACTIVE) begin
        fail("TLP on the link interrupted by an idle cycle");
      end
      if (phy_tx.valid && phy_ready) begin
        wire_beat(phy_tx);
      end

      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (dllp_in[slot].valid &&
            (dllp_in[slot].kind == DLLP_KIND_ACK || dllp_in[slot].kind == DLLP_KIND_NAK)) begin
          dut_acknak(dllp_in[slot].kind == DLLP_KIND_NAK, dllp_in[slot].seq);
        end
      end

      // Request handshakes
      if (watch_request(acknak_valid, acknak_taken, ACKNAK_BOUND, "acknak_taken_o", "Ack or Nak",
                        acknak_took, acknak_wait)) begin
        exp_acknak_nak.push_back(acknak_nak);
        exp_acknak_seq.push_back(acknak_seq);
      end
      if (watch_request(fc_valid, fc_taken, fc_urgent ? URGENT_BOUND : ROUTINE_BOUND,
                        "fc_dllp_taken_o",
                        $sformatf("%s flow control DLLP", fc_urgent ? "urgent" : "routine"),
                        fc_took, fc_wait)) begin
        exp_fc.push_back(fc_body);
      end

      // Event outputs
      n_protocol   += dl_protocol;
      n_replay_out += replay_event;
      n_nak_rx     += nak_rx;
      n_nak_tx     += nak_tx;
      n_tlp_sent   += tlp_sent;
      n_rollover   += (replay_rollover && !rollover_q);
      n_retrain    += (retrain_req && !retrain_q);
      n_timeout    += (replay_timeout && !timeout_q);
      rollover_q    = replay_rollover;
      retrain_q     = retrain_req;
      timeout_q     = replay_timeout;
    end
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  function automatic void model_reset();
    tl_order.delete();
    tl_abs.delete();
    w_in_tlp        = 1'b0;
    max_seen        = -1;
    new_ptr         = 0;
    last_start_abs  = -1;
    last_start_null = 1'b0;
    ackd            = -1;
    hist_time.delete();
    hist_value.delete();
    nak_watch       = 1'b0;
    r_nrs           = 0;
    r_nak_scheduled = 1'b0;
    r_ack_pending   = 1'b0;
    pipe_due.delete();
    pipe_nak.delete();
    pipe_seq.delete();
  endfunction

  task automatic start_link();
    tlp_in       = '0;
    acknak_valid = 1'b0;
    fc_valid     = 1'b0;
    dl_state     = DL_INACTIVE;
    rst_ni       = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    model_reset();
    repeat (2) @(negedge clk_i);
    dl_state = DL_INIT;
    repeat (20) @(negedge clk_i);
    dl_state = DL_ACTIVE;
  endtask

  // Replay timer off, and every Ack or Nak comes from the test
  task automatic start_acked_by_test(input int payload);
    replay_limit = 16'hFFFF;
    auto_ack     = 1'b0;
    max_payload  = payload;
    start_link();
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk_i);
  endtask

  // Offer count TLPs and wait until they have all left on the link
  task automatic send_tlps(input int count);
    tl_target += count;
    tl_run();
    wait_link_idle(2000);
  endtask

  task automatic wait_link_idle(input int bound);
    int start;
    start = cycle;
    while (!(new_ptr == tl_order.size() && !w_in_tlp && cycle - last_end_cycle > 8)) begin
      if (cycle - start > bound) begin
        fail("link did not go idle");
        return;
      end
      @(negedge clk_i);
    end
  endtask

  task automatic wait_start_of(input int abs_index, input int bound);
    int starts;
    int start;
    starts = n_starts;
    start  = cycle;
    while (!(n_starts != starts && last_start_abs == abs_index)) begin
      if (n_starts != starts) begin
        starts = n_starts;
      end
      if (cycle - start > bound) begin
        fail($sformatf("TLP %0d was not sent", seq_of(abs_index)));
        return;
      end
      @(negedge clk_i);
    end
  endtask

  task automatic drain(input int bound);
    int start;
    auto_ack = 1'b1;
    start    = cycle;
    if (max_seen > ackd) begin
      r_ack_pending = 1'b1;
    end
    while (!(tl_offered == tl_target && !tl_busy && new_ptr == tl_order.size() &&
             r_nrs == tl_abs.size() && ackd == max_seen && pipe_due.size() == 0)) begin
      if (cycle - start > bound) begin
        fail($sformatf("no drain: delivered %0d of %0d, acknowledged %0d of %0d", r_nrs,
                       tl_abs.size(), ackd + 1, max_seen + 1));
        return;
      end
      @(negedge clk_i);
    end
    req_stop = 1'b1;
    wait_cycles(ROUTINE_BOUND + 100);
  endtask

  task automatic run_random();
    fork
      begin
        tl_target = n_tlps;
        tl_run();
      end
    join_none
    wait (tl_offered == n_tlps && !tl_busy);
    drain(20000);
  endtask

  task automatic final_checks();
    if (exp_acknak_nak.size() != 0) begin
      fail($sformatf("%0d taken Ack or Nak requests never sent", exp_acknak_nak.size()));
    end
    if (exp_fc.size() != 0) begin
      fail($sformatf("%0d taken flow control requests never sent", exp_fc.size()));
    end
    if (n_nak_tx != n_nak_wire) begin
      fail($sformatf("nak_tx_o %0d times for %0d Naks sent", n_nak_tx, n_nak_wire));
    end
    if (n_protocol != n_protocol_expected) begin
      fail($sformatf("dl_protocol_o %0d times for %0d Acks or Naks outside the window",
                     n_protocol, n_protocol_expected));
    end
    if (n_nak_rx < n_naks_accepted || n_nak_rx > n_naks_given) begin
      fail($sformatf("nak_rx_o %0d times for %0d accepted Naks", n_nak_rx, n_naks_accepted));
    end
    if (n_tlp_sent < n_new || n_tlp_sent > n_wire) begin
      fail($sformatf("tlp_sent_o %0d times for %0d new TLPs", n_tlp_sent, n_new));
    end
    $display("TLPs on the link %0d (new %0d), replay starts %0d, delivered %0d", n_wire, n_new,
             n_jumps, r_nrs);
    $display("replay_o %0d, timeouts %0d, rollovers %0d, Naks in %0d, Naks out %0d, protocol %0d",
             n_replay_out, n_timeout, n_rollover, n_naks_given, n_nak_wire, n_protocol);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_basic();
    replay_limit = 16'd2000;
    start_link();
    run_random();
    if (n_jumps != 0 || n_replay_out != 0 || n_timeout != 0) begin
      fail("replay without an error");
    end
  endtask

  task automatic test_errors();
    replay_limit = 16'd400;
    pct_corrupt  = 3;
    pct_ack_drop = 10;
    pct_null     = 5;
    start_link();
    run_random();
    if (n_jumps == 0 || n_replay_out == 0) begin
      fail("no replay under errors");
    end
  endtask

  task automatic test_seq_wrap();
    replay_limit = 16'd300;
    n_tlps       = 9000;
    max_payload  = 2;
    tl_max_idle  = 0;
    pct_corrupt  = 1;
    pct_ready    = 80;
    start_link();
    run_random();
  endtask

  // Ack in mid replay that purges the rest ends the replay
  task automatic test_ack_in_replay();
    start_acked_by_test(24);
    send_tlps(16);
    inject(1'b1, seq_of(-1));
    wait_start_of(1, 400);
    inject(1'b0, seq_of(15));
    wait_cycles(300);
    send_tlps(4);
    if (last_start_abs != 19) begin
      fail("new TLPs after the purged replay did not continue at 16");
    end
    drain(4000);
  endtask

  // Ack and Nak naming ACKD_SEQ
  task automatic test_ackd_seq();
    int jumps;
    start_acked_by_test(4);
    send_tlps(100);
    inject(1'b0, seq_of(99));
    wait_cycles(20);
    send_tlps(3);
    inject(1'b0, seq_of(99));
    wait_cycles(40);
    jumps = n_jumps;
    inject(1'b1, seq_of(99));
    wait_start_of(102, 400);
    if (n_jumps != jumps + 1) begin
      fail("Nak naming ACKD_SEQ did not replay everything");
    end
    if (n_protocol != 0) begin
      fail("Ack or Nak naming ACKD_SEQ reported as a protocol error");
    end
    drain(4000);
  endtask

  // Acks and Naks outside the window, also half the field away and across the wrap
  task automatic test_window();
    start_acked_by_test(4);
    send_tlps(100);
    inject(1'b0, seq_of(99));
    wait_cycles(20);
    send_tlps(5);
    inject(1'b0, seq_of(105));
    inject(1'b0, seq_of(98));
    inject(1'b0, seq_of(104 - SEQ_HALF));
    inject(1'b1, seq_of(205));
    wait_cycles(40);
    inject(1'b1, seq_of(99));
    wait_start_of(104, 400);
    inject(1'b0, seq_of(101));
    wait_cycles(20);
    inject(1'b1, seq_of(100));
    wait_cycles(20);
    inject(1'b1, seq_of(101));
    wait_start_of(104, 400);
    inject(1'b0, seq_of(104));
    wait_cycles(40);

    auto_ack  = 1'b1;
    max_payload = 0;
    send_tlps(4090 - 105);
    drain(20000);
    req_stop = 1'b0;
    auto_ack = 1'b0;
    send_tlps(8);
    inject(1'b0, seq_of(4094));
    inject(1'b0, seq_of(4099));
    inject(1'b0, seq_of(4093));
    wait_cycles(20);
    inject(1'b1, seq_of(4096));
    wait_start_of(4097, 400);
    inject(1'b0, seq_of(4097));
    wait_cycles(40);
    if (n_protocol_expected != 7) begin
      fail($sformatf("test sent %0d Acks or Naks outside the window, expected 7", n_protocol_expected));
    end
    drain(4000);
  endtask

  // Nak in mid replay restarts it after the TLP being sent
  task automatic test_nak_in_replay();
    start_acked_by_test(24);
    send_tlps(8);
    inject(1'b1, seq_of(-1));
    wait_start_of(2, 400);
    inject(1'b1, seq_of(0));
    wait_start_of(7, 600);
    wait_cycles(40);
    if (n_jumps < 2) begin
      fail("Nak in mid replay did not restart it");
    end
    if (n_replay_out < 2) begin
      fail($sformatf("replay_o %0d times for two replays", n_replay_out));
    end
    drain(4000);
  endtask

  // Replay timer, and REPLAY_NUM rollover on the fourth timeout
  task automatic test_timeout();
    int first_end;
    int jumps;
    replay_limit = 16'd300;
    auto_ack     = 1'b0;
    max_payload  = 8;
    start_link();
    fork
      begin
        tl_target = 3;
        tl_run();
      end
    join_none
    wait (n_wire == 1);
    first_end = cycle;
    jumps     = n_jumps;
    while (n_jumps == jumps && cycle - first_end < 1000) begin
      @(negedge clk_i);
    end
    if (n_jumps == jumps) begin
      fail("no replay after the replay timer");
    end else if (cycle - first_end < 300 - 20 || cycle - first_end > 300 + 150) begin
      fail($sformatf("replay %0d cycles after the first TLP, limit 300", cycle - first_end));
    end
    wait_cycles(20);
    if (n_timeout != 1) begin
      fail($sformatf("replay_timeout_o %0d times for one timeout", n_timeout));
    end
    while (n_timeout < 3 && cycle - first_end < 4000) @(negedge clk_i);
    wait_cycles(20);
    if (n_rollover != 0 || n_retrain != 0) begin
      fail("REPLAY_NUM rollover before the fourth replay");
    end
    while (n_timeout < 4 && cycle - first_end < 5000) @(negedge clk_i);
    wait_cycles(20);
    if (n_rollover != 1 || n_retrain == 0) begin
      fail($sformatf("%0d rollovers and %0d retrain requests after four timeouts", n_rollover,
                     n_retrain));
    end
    drain(4000);
  endtask

  // REPLAY_NUM rollover on the fourth Nak, reset by an Ack that purges
  task automatic test_rollover();
    start_acked_by_test(8);
    send_tlps(4);
    repeat (3) begin
      inject(1'b1, seq_of(-1));
      wait_start_of(3, 400);
      wait_cycles(20);
    end
    if (n_rollover != 0 || n_retrain != 0) begin
      fail("REPLAY_NUM rollover before the fourth replay");
    end
    inject(1'b1, seq_of(-1));
    wait_cycles(100);
    if (n_rollover != 1 || n_retrain == 0) begin
      fail($sformatf("%0d rollovers and %0d retrain requests after four Naks", n_rollover,
                     n_retrain));
    end
    wait_link_idle(1000);
    inject(1'b0, seq_of(3));
    wait_cycles(20);
    send_tlps(4);
    repeat (3) begin
      inject(1'b1, seq_of(3));
      wait_start_of(7, 400);
      wait_cycles(20);
    end
    if (n_rollover != 1) begin
      fail("Ack that purged did not reset REPLAY_NUM");
    end
    drain(4000);
  endtask

  // Replay store fills with short TLPs before 2,048 are outstanding
  task automatic test_window_fill();
    int last_starts;
    int quiet;
    tl_max_idle = 0;
    start_acked_by_test(0);
    fork
      begin
        tl_target = 3000;
        tl_run();
      end
    join_none
    quiet       = 0;
    last_starts = 0;
    while (quiet < 300) begin
      @(negedge clk_i);
      quiet       = (n_starts == last_starts) ? quiet + 1 : 0;
      last_starts = n_starts;
    end
    $display("outstanding TLPs when the replay store is full: %0d", max_seen + 1);
    if (max_seen + 1 < 400 || max_seen + 1 > SEQ_HALF) begin
      fail($sformatf("%0d TLPs outstanding when transmission stopped", max_seen + 1));
    end
    inject(1'b0, seq_of(max_seen));
    auto_ack = 1'b1;
    wait (tl_offered == 3000 && !tl_busy);
    drain(20000);
  endtask

  task automatic quiet_requests();
    req_stop = 1'b1;
    while (acknak_valid || fc_valid || exp_acknak_nak.size() != 0 || exp_fc.size() != 0) begin
      @(negedge clk_i);
    end
  endtask

  // Link down with TLPs outstanding, then reset in mid traffic
  task automatic test_link_down();
    int starts;
    replay_limit = 16'd500;
    auto_ack     = 1'b0;
    max_payload  = 16;
    start_link();
    send_tlps(6);
    quiet_requests();
    dl_state = DL_INACTIVE;
    wait_cycles(30);
    model_reset();
    req_stop = 1'b0;
    dl_state = DL_INIT;
    starts   = n_starts;
    fork
      begin
        tl_target += 2;
        tl_run();
      end
    join_none
    wait_cycles(60);
    if (n_starts != starts) begin
      fail("TLP sent in DL_Init");
    end
    dl_state = DL_ACTIVE;
    wait (!tl_busy);
    wait_link_idle(1000);
    auto_ack = 1'b1;
    send_tlps(10);
    drain(4000);

    req_stop = 1'b0;
    auto_ack = 1'b0;
    send_tlps(5);
    inject(1'b1, seq_of(ackd));
    wait_start_of(ackd + 2, 400);
    rst_ni = 1'b0;
    @(negedge clk_i);
    acknak_valid = 1'b0;
    fc_valid     = 1'b0;
    exp_acknak_nak.delete();
    exp_acknak_seq.delete();
    exp_fc.delete();
    wait_cycles(2);
    model_reset();
    rst_ni = 1'b1;
    send_tlps(5);
    drain(4000);
  endtask

  initial begin
    tlp_in       = '0;
    dllp_in      = '0;
    phy_ready    = 1'b0;
    acknak_valid = 1'b0;
    acknak_nak   = 1'b0;
    acknak_seq   = '0;
    fc_valid     = 1'b0;
    fc_urgent    = 1'b0;
    fc_body      = '0;
    dl_state     = DL_INACTIVE;
    replay_limit = 16'd300;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "tx_basic";
    end
    void'($value$plusargs("TLPS=%d", n_tlps));
    trace = $test$plusargs("TRACE");
    case (test_name)
      "tx_basic":         `GSW_TEST(test_basic())
      "tx_errors":        `GSW_TEST(test_errors())
      "tx_seq_wrap":      `GSW_TEST(test_seq_wrap())
      "tx_ack_in_replay": `GSW_TEST(test_ack_in_replay())
      "tx_ackd_seq":      `GSW_TEST(test_ackd_seq())
      "tx_window":        `GSW_TEST(test_window())
      "tx_nak_in_replay": `GSW_TEST(test_nak_in_replay())
      "tx_timeout":       `GSW_TEST(test_timeout())
      "tx_rollover":      `GSW_TEST(test_rollover())
      "tx_window_fill":   `GSW_TEST(test_window_fill())
      "tx_link_down":     `GSW_TEST(test_link_down())
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    report_verdict();
  end

endmodule

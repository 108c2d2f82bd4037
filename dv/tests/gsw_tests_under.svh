// ============================================================================
// gsw_tests_under.svh : underruns against a draining queue
// ============================================================================

localparam int UNDER_SMALL          = 1;
localparam int UNDER_SECOND         = 4;
localparam int UNDER_LONG           = 3;
localparam int UNDER_TARGET         = 2;
localparam int UNDER_LONG_DWS       = 128;
localparam int UNDER_SHORTEST_DWS   = 64;
localparam int UNDER_LONG_PER_ROUND = 3;
localparam int UNDER_ROUNDS         = 48;
localparam int UNDER_BACKLOG        = 40;
localparam int UNDER_FANOUT_BACKLOG = 16;
localparam int UNDER_DRAIN          = 600;
localparam int UNDER_HOLD_LIMIT     = 4000;
localparam int UNDER_PAUSE_SLOTS    = 40;
localparam int UNDER_PAUSE_STEP     = 36;

// Posted credits of the partners, small so that a hold takes effect after a
// few TLPs
localparam int UNDER_TARGET_PH      = 16;
localparam int UNDER_TARGET_PD      = 192;
localparam int UNDER_FANOUT_PH      = 8;
localparam int UNDER_FANOUT_PD      = 64;

// Module variables, because a forked process may hold its own copy of a local
bit            under_watching;
int            under_pause_dw;
int            under_pause_slots;
int            under_pauses;
gsw_tlp        under_long_sent[$];

// ============================================================================
// Helpers
// ============================================================================
// Ports that one of the two fan-out sources queues to besides the target
function automatic bit under_fanout_port(input int source, input int port);
  return port != source && !(source == UNDER_SMALL && port == UNDER_TARGET);
endfunction

// The partner of the long writes sends idle slots once the frame reaches
// under_pause_dw, once per frame. Replayed frames go through unpaused.
task automatic under_pause_ingress();
  longint unsigned paused_frame;
  paused_frame = '1;
  while (under_watching) begin
    if (partners[UNDER_LONG].tx_frame_active && !partners[UNDER_LONG].tx_frame_nullify &&
        partners[UNDER_LONG].replay_index < 0 &&
        partners[UNDER_LONG].tx_frame.size() > UNDER_SHORTEST_DWS &&
        partners[UNDER_LONG].tx_pos == under_pause_dw &&
        partners[UNDER_LONG].tx_tlps != paused_frame) begin
      paused_frame                     = partners[UNDER_LONG].tx_tlps;
      partners[UNDER_LONG].tx_gap_left = under_pause_slots;
      under_pauses++;
    end
    @(posedge clk);
  end
endtask

task automatic under_hold(input bit [NUM_PORTS-1:0] ports, input bit hold);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (ports[port]) begin
      partners[port].withhold[0][int'(CLASS_P)] = hold;
      if (!hold) partners[port].release_held(0, CLASS_P);
    end
  end
endtask

// Backlog of one-DW writes from the small source, sent while the targets hold
// their credits. Returns once neither the target receives nor the source
// sends for a while. The source may keep some of them while its own credits
// run short.
task automatic under_backlog(input bit fanout);
  int last_delivered;
  int last_queued;
  int queued;
  int quiet;
  int waited;

  for (int count = 0; count < UNDER_TARGET_PH + UNDER_BACKLOG; count++) begin
    partners[UNDER_SMALL].send(make_write(UNDER_SMALL, UNDER_TARGET, 1));
  end
  if (fanout) begin
    for (int count = 0; count < UNDER_FANOUT_PH + UNDER_FANOUT_BACKLOG; count++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (under_fanout_port(UNDER_SMALL, port)) begin
          partners[UNDER_SMALL].send(make_write(UNDER_SMALL, port, 1));
        end
        if (under_fanout_port(UNDER_SECOND, port)) begin
          partners[UNDER_SECOND].send(make_write(UNDER_SECOND, port, 1));
        end
      end
    end
  end

  last_delivered = -1;
  last_queued    = -1;
  quiet          = 0;
  waited         = 0;
  while (waited < UNDER_HOLD_LIMIT && quiet < 100) begin
    @(posedge clk);
    waited++;
    queued = partners[UNDER_SMALL].tx_q.size() + partners[UNDER_SECOND].tx_q.size();
    quiet  = (model_env.sb.delivered[UNDER_TARGET] == last_delivered && queued == last_queued) ?
        quiet + 1 : 0;
    last_delivered = model_env.sb.delivered[UNDER_TARGET];
    last_queued    = queued;
  end
  if (waited >= UNDER_HOLD_LIMIT) begin
    tb_error($sformatf("port %0d still receiving from port %0d after %0d cycles of hold",
                       UNDER_TARGET, UNDER_SMALL, UNDER_HOLD_LIMIT));
  end
endtask

// A nullified copy of a long write carries the header and a prefix of the
// payload as sent, and zeros after the last cell sent
task automatic under_check_copy(input dw_q_t frame, inout int checked);
  gsw_tlp sent;
  dw_q_t  body;
  bit     zeros;

  foreach (under_long_sent[index]) begin
    if (frame.size() >= 5 && frame[1] == under_long_sent[index].hdr[0] &&
        frame[2] == under_long_sent[index].hdr[1] &&
        frame[3] == under_long_sent[index].hdr[2]) begin
      sent = under_long_sent[index];
    end
  end
  if (sent == null) return;
  checked++;
  sent.to_dws(body);
  if (frame.size() - 2 > body.size()) begin
    tb_error($sformatf("port %0d: nullified copy of %0d DWs for a TLP of %0d", UNDER_TARGET,
                       frame.size() - 2, body.size()));
    return;
  end
  zeros = 1'b0;
  for (int index = sent.hdr.size(); index < frame.size() - 2; index++) begin
    if (!zeros && frame[1+index] != body[index]) zeros = 1'b1;
    if (zeros && frame[1+index] != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h, sent %08h", UNDER_TARGET,
                         index, frame[1+index], body[index]));
      return;
    end
  end
endtask

// ============================================================================
// Underruns while a backlog of one queue drains
// ============================================================================
// Port 1 queues one-DW writes to port 2 while port 2's partner holds its
// posted credits, and keeps sending them after the release, so the queue
// issues back to back. Port 3 sends 512-byte writes to port 2 that are cut
// through and pause in mid-TLP, so each underruns and rewinds the queue
// while it issues. The pause point, its length, the length of the writes and
// their start against the release are swept over the rounds. In every other
// round ports 1 and 4 also queue writes to every other port while all
// partners hold their credits. Their queues then drain at once from two
// partitions, so the link store reads of port 2's queues wait for their
// grants.
task automatic test_underrun_backlog();
  bit [NUM_PORTS-1:0] held;
  longint unsigned    nullified;
  int                 checked;
  int                 rounds;
  int                 fanout_mode;
  int                 pause_base;

  rounds      = UNDER_ROUNDS;
  fanout_mode = 1;
  pause_base  = UNDER_PAUSE_SLOTS;
  void'($value$plusargs("UNDER_ROUNDS=%d", rounds));
  void'($value$plusargs("UNDER_FANOUT=%d", fanout_mode));
  void'($value$plusargs("UNDER_PAUSE=%d", pause_base));

  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port == UNDER_TARGET) begin
      partners[port].set_credits(0, CLASS_P, UNDER_TARGET_PH, UNDER_TARGET_PD);
    end else begin
      partners[port].set_credits(0, CLASS_P, UNDER_FANOUT_PH, UNDER_FANOUT_PD);
    end
  end
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[0].keep_rx                   = 1'b0;
  partners[UNDER_TARGET].keep_nullified = 1'b1;
  nullified                             = partners[UNDER_TARGET].rx_nullified;
  under_pauses                          = 0;
  under_long_sent.delete();

  under_watching = 1'b1;
  fork
    under_pause_ingress();
  join_none

  for (int round = 0; round < rounds; round++) begin
    bit fanout;
    int length;
    int lead;
    int step;
    int next_long;
    int long_left;
    int pauses_before;
    gsw_tlp first_long;

    // The read engine follows a long write closely only in its last group of
    // cells, so the pause falls in one of its last four beats
    fanout            = (fanout_mode == 2) || (fanout_mode == 1 && (round + round / 4) % 2 == 1);
    length            = UNDER_LONG_DWS - 32 * ((round / 4) % 3);
    under_pause_dw    = 8 * ((length + 4) / 8 - round % 4);
    under_pause_slots = pause_base + UNDER_PAUSE_STEP * ((round / 12) % 3);
    lead              = fanout ? (round * 7) % 40 : (round * 37) % 160;

    // Hold and backlog
    held = fanout ? '1 : 8'(1 << UNDER_TARGET);
    under_hold(held, 1'b1);
    wait_cycles(100);
    under_backlog(fanout);

    // The first long write pauses while the credits are held and is released
    // into the drain, when the queues of the small source all issue at once
    first_long = make_write(UNDER_LONG, UNDER_TARGET, length);
    under_long_sent.push_back(first_long);
    pauses_before = under_pauses;
    partners[UNDER_LONG].send(first_long);
    for (step = 0; step < UNDER_HOLD_LIMIT && under_pauses == pauses_before; step++) begin
      @(posedge clk);
    end
    wait_cycles((round * 5) % 32);

    // Release, then stream while the other long writes arrive
    under_hold(held, 1'b0);
    next_long = lead;
    long_left = UNDER_LONG_PER_ROUND - 1;
    for (step = 0; step < UNDER_DRAIN; step++) begin
      if (partners[UNDER_SMALL].tx_q.size() < 4) begin
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, UNDER_TARGET, 1));
        if (fanout) partners[UNDER_SMALL].send(make_write(UNDER_SMALL, other_port(UNDER_SMALL), 1));
      end
      if (fanout && partners[UNDER_SECOND].tx_q.size() < 4) begin
        partners[UNDER_SECOND].send(make_write(UNDER_SECOND, other_port(UNDER_SECOND), 1));
      end
      if (step == next_long && long_left != 0) begin
        gsw_tlp long_write;
        long_write = make_write(UNDER_LONG, UNDER_TARGET, length);
        under_long_sent.push_back(long_write);
        partners[UNDER_LONG].send(long_write);
        long_left--;
        next_long += 40 + 8 * (round % 5);
      end
      @(posedge clk);
    end
    settle(20000);
    tb_note($sformatf("round %0d: pause after DW %0d for %0d slots, %0d nullified copies so far",
                      round, under_pause_dw, under_pause_slots,
                      partners[UNDER_TARGET].rx_nullified - nullified));
    if (model_env.sb.total_outstanding() != 0) begin
      tb_error($sformatf("round %0d: %0d TLPs owed after settling", round,
                         model_env.sb.total_outstanding()));
      break;
    end
  end
  under_watching = 1'b0;
  model_close(60000);

  // Nullified copies
  checked   = 0;
  nullified = partners[UNDER_TARGET].rx_nullified - nullified;
  foreach (partners[UNDER_TARGET].nullified_frames[index]) begin
    under_check_copy(partners[UNDER_TARGET].nullified_frames[index], checked);
  end
  $display("NOTE  port %0d received %0d nullified copies, %0d of them long writes, %0d pauses",
           UNDER_TARGET, nullified, checked, under_pauses);
  if (checked == 0) tb_error("no long write was nullified, so no underrun was exercised");
  check_credits_restored();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_under_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "underrun_backlog": `GSW_TEST(test_underrun_backlog())
    default:            found = 1'b0;
  endcase
endtask

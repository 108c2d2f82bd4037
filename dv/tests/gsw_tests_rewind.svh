// ============================================================================
// gsw_tests_rewind.svh : rewinds reaching a queue that waits for its fetch
// ============================================================================

localparam int REWIND_ROUNDS      = 32;
localparam int REWIND_SKEWS       = 4;
localparam int REWIND_FANOUTS     = 8;
localparam int REWIND_BACKLOG     = 12;
localparam int REWIND_VC1_TC      = 7;
localparam int REWIND_FEED        = 4;
localparam int REWIND_LONG_DWS    = 64;
localparam int REWIND_PAUSE_SLOTS = 60;
localparam int REWIND_LEAD        = 20;
localparam int REWIND_DRAIN       = 400;
localparam int REWIND_HOLD_LIMIT  = 4000;

// Posted credits of the partners on each VC, small so that a hold takes
// effect after a few TLPs
localparam int REWIND_PH          = 16;
localparam int REWIND_PD          = 64;

// ============================================================================
// Helpers
// ============================================================================
// Every partner but the small source's own holds its posted credits
function automatic bit [NUM_PORTS-1:0] rewind_held_ports();
  return ~(8'(1) << UNDER_SMALL);
endfunction

task automatic rewind_hold(input bit [NUM_PORTS-1:0] ports, input bit hold);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (ports[port]) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        partners[port].withhold[vc][int'(CLASS_P)] = hold;
        if (!hold) partners[port].release_held(vc, CLASS_P);
      end
    end
  end
endtask

// Ports that the small source queues to: the target, ports 6 and 7, and a
// subset of ports 0, 4 and 5 chosen by the mask. The number and position of
// the engines that share port 1's link store read port set the phase of the
// target's fetch answers.
function automatic bit [NUM_PORTS-1:0] rewind_fanout(input int mask);
  int                 choice[3] = '{0, 4, 5};
  bit [NUM_PORTS-1:0] ports;

  ports = (8'(1) << UNDER_TARGET) | 8'b1100_0000;
  for (int index = 0; index < 3; index++) begin
    if (mask[index]) ports[choice[index]] = 1'b1;
  end
  return ports;
endfunction

// One-DW writes from the small source on both VCs, queued behind the held
// credits
task automatic rewind_backlog(input bit [NUM_PORTS-1:0] ports);
  int last_queued;
  int quiet;
  int waited;

  for (int count = 0; count < REWIND_PH + REWIND_BACKLOG; count++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ports[port]) begin
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, port, 1));
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, port, 1, REWIND_VC1_TC));
      end
    end
  end

  last_queued = -1;
  quiet       = 0;
  waited      = 0;
  while (waited < REWIND_HOLD_LIMIT && quiet < 100) begin
    @(posedge clk);
    waited++;
    quiet       = (partners[UNDER_SMALL].tx_q.size() == last_queued) ? quiet + 1 : 0;
    last_queued = partners[UNDER_SMALL].tx_q.size();
  end
  if (waited >= REWIND_HOLD_LIMIT) begin
    tb_error($sformatf("port %0d still sending its backlog after %0d cycles", UNDER_SMALL,
                       REWIND_HOLD_LIMIT));
  end
endtask

// ============================================================================
// Rewinds while the small source's queues drain
// ============================================================================
// Port 1 queues one-DW writes on both VCs to port 2 and to several other
// ports while their partners hold their posted credits. Once released, the
// engines fetch successors from port 1's one link store read port, and port
// 2's engine alternates its one fetch register between its two queues from
// port 1, so each of them issues while its successor is still being read.
// A 256-byte write from port 3 to port 2 pauses near its end while the
// credits are held, is cut through after the release and runs dry, and the
// walk of its underrun reaches port 2's queues a few cycles after their last
// issue. The ports that share the read port and the delay of port 2's
// release against the others are swept over the rounds, so the rewind also
// meets the fetch answer in its own cycle.
task automatic test_rewind_fetch();
  longint unsigned nullified;
  int              rounds;
  int              checked;

  rounds = REWIND_ROUNDS;
  void'($value$plusargs("REWIND_ROUNDS=%d", rounds));

  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      partners[port].set_credits(vc, CLASS_P, REWIND_PH, REWIND_PD);
    end
  end
  bring_up('1);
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
    gsw_tlp             long_write;
    bit [NUM_PORTS-1:0] fanout;
    int                 pauses_before;
    int                 skew;
    int                 step;
    int                 feed_port;

    under_pause_dw    = REWIND_LONG_DWS - 8;
    under_pause_slots = REWIND_PAUSE_SLOTS;
    fanout            = rewind_fanout(7 - round % REWIND_FANOUTS);
    skew              = (round / REWIND_FANOUTS) % REWIND_SKEWS;

    // Hold and backlog
    rewind_hold(rewind_held_ports(), 1'b1);
    wait_cycles(100);
    rewind_backlog(fanout);

    // The long write pauses while the credits are held
    long_write = make_write(UNDER_LONG, UNDER_TARGET, REWIND_LONG_DWS);
    under_long_sent.push_back(long_write);
    pauses_before = under_pauses;
    partners[UNDER_LONG].send(long_write);
    for (step = 0; step < REWIND_HOLD_LIMIT && under_pauses == pauses_before; step++) begin
      @(posedge clk);
    end
    wait_cycles(REWIND_LEAD);

    // Release the target a few cycles after the other ports, and keep the
    // small source's queues fed while they drain
    rewind_hold(rewind_held_ports() & ~(8'(1) << UNDER_TARGET), 1'b0);
    wait_cycles(skew);
    rewind_hold(8'(1) << UNDER_TARGET, 1'b0);
    feed_port = UNDER_TARGET;
    for (step = 0; step < REWIND_DRAIN; step++) begin
      if (partners[UNDER_SMALL].tx_q.size() < REWIND_FEED) begin
        do feed_port = (feed_port + 1) % NUM_PORTS; while (!fanout[feed_port]);
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, UNDER_TARGET, 1));
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, UNDER_TARGET, 1, REWIND_VC1_TC));
        partners[UNDER_SMALL].send(make_write(UNDER_SMALL, feed_port, 1, REWIND_VC1_TC));
      end
      @(posedge clk);
    end
    settle(20000);
    tb_note($sformatf("round %0d: ports %b, skew %0d, %0d nullified copies so far", round,
                      fanout, skew, partners[UNDER_TARGET].rx_nullified - nullified));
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
task automatic gsw_run_rewind_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rewind_fetch": `GSW_TEST(test_rewind_fetch())
    default:        found = 1'b0;
  endcase
endtask

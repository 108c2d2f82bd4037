// ============================================================================
// gsw_tests_egress.svh : top-level tests of the egress and cut-through
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Faults during cut-through
// ============================================================================
// Egress link-down while a TLP is cut through to it (R13)
task automatic test_egress_linkdown_cut();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int index = 0; index < 12; index++) partners[0].send(make_write(0, 5, 128));
  repeat (20000) begin
    if (model_env.tx_in_tlp[5] && partners[0].tx_frame_active) break;
    @(posedge clk);
  end
  phys[5].link_down(100);
  settle_errors();

  // Traffic flows again and every cell and credit returns
  random_traffic(300, 20);
  model_close(60000);
  check_credits_restored();
endtask

// LCRC failure of a TLP whose copy is already on the egress link
task automatic test_lcrc_cut_through();
  longint unsigned nullified;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  nullified = partners[4].rx_nullified;
  for (int attempt = 0; attempt < 4; attempt++) begin
    phys[1].rx_lcrc_pick.push_back(phys[1].rx_tlps + 2);
    for (int index = 0; index < 4; index++) partners[1].send(make_write(1, 4, 128));
    settle_errors();
  end
  $display("NOTE  port 4 received %0d nullified copies", partners[4].rx_nullified - nullified);
  if (partners[4].rx_nullified == nullified) begin
    tb_error("no cut-through copy was nullified after an ingress LCRC failure");
  end
  random_traffic(300, 20);
  check_port_counters(60000);
  model_close(60000);
  check_credits_restored();
endtask

// Ingress link-down in the middle of a TLP that is being cut through
function automatic bit cut_in_progress(input int source, input int target);
  gsw_tlp sending;
  if (!partners[source].tx_frame_active || partners[source].replay_buf.size() == 0 ||
      !model_env.tx_parser[target].busy || model_env.tx_parser[target].words.size() < 3) begin
    return 1'b0;
  end
  sending = partners[source].replay_buf[partners[source].replay_buf.size() - 1].tlp;
  return model_env.tx_parser[target].words[2][31:8] == {sending.requester_id(), sending.tag()};
endfunction

task automatic test_ingress_linkdown_cut();
  longint unsigned nullified;
  bit              cut;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  nullified = partners[6].rx_nullified;

  // At line rate the zero-load latency outlasts a 512-byte write, so the
  // ingress is paced at one TLP beat in four to let the egress copy start first.
  partners[2].tlp_beat_gap = 3;
  for (int index = 0; index < 4; index++) partners[2].send(make_write(2, 6, 128));
  repeat (20000) begin
    cut = cut_in_progress(2, 6);
    if (cut) break;
    @(posedge clk);
  end
  if (!cut) tb_error("no TLP from port 2 was seen on port 6 before its last beat was sent");
  $display("NOTE  port 6 started the TLP with %0d of its %0d DWs received on port 2",
           partners[2].tx_pos, partners[2].tx_frame.size());

  // Cut the ingress link in the middle of the TLP
  phys[2].link_down(100);
  partners[2].tx_q.delete();
  partners[2].tlp_beat_gap = 0;
  settle_errors();
  if (partners[6].rx_nullified - nullified != 1) begin
    tb_error($sformatf("port 6 received %0d nullified copies after an ingress link-down, not 1",
                       partners[6].rx_nullified - nullified));
  end
  check_err_regs(2);

  // Link returns and later traffic is delivered in order
  random_traffic(300, 20);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Port arbitration weights
// ============================================================================
// Ports 1 and 2 both flood port 5 with 256-byte writes. Deliveries 10 to 110
// at port 5, while both sources are backlogged, give the share of port 1.
task automatic arbitration_share(input logic [31:0] weights, output real ratio);
  int first;
  int from_one;
  int from_two;
  axi_write(port_register(5, PORT_ARB), weights);
  first = model_env.egress_log[5].size();
  for (int count = 0; count < 150; count++) begin
    partners[1].send(make_write(1, 5, 64));
    partners[2].send(make_write(2, 5, 64));
  end
  settle(60000);
  from_one = 0;
  from_two = 0;
  for (int index = first + 10; index < first + 110; index++) begin
    if (model_env.egress_log[5][index].requester_id() == source_rid(1)) from_one++;
    if (model_env.egress_log[5][index].requester_id() == source_rid(2)) from_two++;
  end
  ratio = (from_two == 0) ? 100.0 : real'(from_one) / real'(from_two);
  $display("NOTE  PORT_ARB %08h: %0d TLPs from port 1, %0d from port 2", weights, from_one,
           from_two);
endtask

task automatic test_port_arb_weights();
  real equal_ratio;
  real weighted_ratio;

  bring_up();
  keep_received(1'b0);
  arbitration_share(32'h1111_1111, equal_ratio);
  arbitration_share(32'h1111_1031, weighted_ratio);
  if (equal_ratio < 0.75 || equal_ratio > 1.33) begin
    tb_error($sformatf("ports 1 and 2 share port 5 %0.2f to 1 with equal weights", equal_ratio));
  end
  if (weighted_ratio < 3.0 || weighted_ratio > 5.5) begin
    tb_error($sformatf("ports 1 and 2 share port 5 %0.2f to 1 with weights 3 and 0, expected 4",
                       weighted_ratio));
  end
  axi_write(port_register(5, PORT_ARB), 32'h1111_1111);
  model_close();
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int STREAM_WARMUP = 2000;
localparam int STREAM_CYCLES = 20000;
localparam int FANOUT_QUIET  = 600;
localparam int FANOUT_LIMIT  = 20000;
localparam int FANOUT_DRAIN  = 20000;

// ============================================================================
// Helpers
// ============================================================================
function automatic real beat_ratio(input int port);
  if (model_env.offered_beats[port] == 0) return 0.0;
  return real'(model_env.tlp_beats[port]) / real'(model_env.offered_beats[port]);
endfunction

// ============================================================================
// One queue, one-DW writes
// ============================================================================
// Port 0 streams one-DW posted writes to port 1 with its transmit queue never
// empty, so every write lands in the same queue and the egress shows the
// issue rate of a single queue. The ingress link carries one such TLP a beat.
task automatic test_stream_1dw();
  localparam int SOURCE = 0;
  localparam int TARGET = 1;
  longint rx_before;
  longint rx_tlps;
  real    ratio;

  bring_up();
  keep_received(1'b0);
  partners[SOURCE].keep_rx = 1'b0;
  model_env.keep_egress    = 1'b0;

  for (int step = 0; step < STREAM_WARMUP + STREAM_CYCLES; step++) begin
    if (step == STREAM_WARMUP) begin
      model_env.clear_figures();
      model_env.measuring = 1'b1;
      rx_before           = phys[SOURCE].rx_tlps;
    end
    if (partners[SOURCE].tx_q.size() < 8) begin
      partners[SOURCE].send(make_write(SOURCE, TARGET, 1));
    end
    @(posedge clk);
  end
  model_env.measuring = 1'b0;
  rx_tlps             = phys[SOURCE].rx_tlps - rx_before;

  ratio = beat_ratio(TARGET);
  $display("NOTE  port %0d: %0d TLPs received from the partner in %0d cycles", SOURCE, rx_tlps,
           STREAM_CYCLES);
  $display("NOTE  port %0d: %0d TLP beats of %0d offered, %0d TLPs", TARGET,
           model_env.tlp_beats[TARGET], model_env.offered_beats[TARGET],
           model_env.tlps_sent[TARGET]);
  $display("FIGURE: one-DW write stream from port %0d to port %0d, %.2f%% of offered beats carry TLP bytes (one TLP every %.2f cycles)",
           SOURCE, TARGET, ratio * 100.0,
           (model_env.tlps_sent[TARGET] == 0) ? 0.0 :
           real'(STREAM_CYCLES) / real'(model_env.tlps_sent[TARGET]));
  model_close(60000);
endtask

// ============================================================================
// Fan-out of 64-byte writes from one partition
// ============================================================================
// Ports 1 to 7 advertise one posted header credit and hold it, so the switch
// sends one write to each and queues the rest, while port 0 fills its
// partition with 64-byte writes to all seven in turn until its credits stop
// it. The seven partners then raise their limits in one cycle and port 0
// keeps sending. The figure of each port covers the cycles from its first
// TLP start after the raise until the last write queued before it has left,
// so each queue holds a backlog throughout and every issue needs a fetch.
task automatic test_fanout_64b();
  int          backlog[NUM_PORTS];
  int          sent_order[$];
  int          delivered_before[NUM_PORTS];
  longint      offered_before[NUM_PORTS];
  longint      beats_at[NUM_PORTS];
  longint      offered_at[NUM_PORTS];
  int          cycles_at[NUM_PORTS];
  bit          done[NUM_PORTS];
  int          done_count;
  int          target;
  int          quiet;
  int          waited;
  int          queued_before;
  int          worst_port;
  real         worst;
  real         ratio;

  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].set_credits(0, CLASS_P, 1, 512);
    partners[port].withhold[0][int'(CLASS_P)] = 1'b1;
  end
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx   = 1'b0;
  model_env.keep_egress = 1'b0;

  // Backlog
  for (int port = 1; port < NUM_PORTS; port++) begin
    backlog[port]          = 0;
    delivered_before[port] = model_env.sb.delivered[port];
  end
  target = 1;
  quiet  = 0;
  waited = 0;
  while (quiet < FANOUT_QUIET && waited < FANOUT_LIMIT) begin
    queued_before = partners[0].tx_q.size();
    if (partners[0].tx_q.size() < 4) begin
      partners[0].send(make_write(0, target, 16));
      sent_order.push_back(target);
      backlog[target]++;
      target = (target == NUM_PORTS - 1) ? 1 : target + 1;
    end
    @(posedge clk);
    quiet = (partners[0].tx_q.size() >= queued_before && queued_before >= 4) ? quiet + 1 : 0;
    waited++;
  end

  // Writes still waiting at the partner for credits, and the one write each
  // port took on its single credit, are not part of the backlog
  for (int index = 0; index < partners[0].tx_q.size(); index++) begin
    backlog[sent_order[sent_order.size() - 1 - index]]--;
  end
  for (int port = 1; port < NUM_PORTS; port++) begin
    backlog[port]          -= model_env.sb.delivered[port] - delivered_before[port];
    delivered_before[port]  = model_env.sb.delivered[port];
    $display("NOTE  port %0d: %0d writes queued in the switch before the raise", port,
             backlog[port]);
  end

  // Drain, with port 0 still sending. The raise keeps the outstanding
  // credits below half the 8-bit field.
  model_env.clear_figures();
  model_env.measuring = 1'b1;
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].withhold[0][int'(CLASS_P)] = 1'b0;
    partners[port].held_hdr[0][int'(CLASS_P)] += 120;
    partners[port].release_held(0, CLASS_P);
    done[port] = 1'b0;
  end
  done_count = 0;
  waited     = 0;
  while (done_count < NUM_DS_PORTS && waited < FANOUT_DRAIN) begin
    if (partners[0].tx_q.size() < 4) begin
      partners[0].send(make_write(0, target, 16));
      target = (target == NUM_PORTS - 1) ? 1 : target + 1;
    end
    @(posedge clk);
    waited++;
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (model_env.first_tx_cycle[port] < 0) begin
        offered_before[port] = model_env.offered_beats[port];
      end
      if (!done[port] && model_env.sb.delivered[port] - delivered_before[port] >= backlog[port]) begin
        done[port]       = 1'b1;
        beats_at[port]   = model_env.tlp_beats[port];
        offered_at[port] = model_env.offered_beats[port] - offered_before[port];
        cycles_at[port]  = waited;
        done_count++;
      end
    end
  end
  model_env.measuring = 1'b0;
  if (done_count < NUM_DS_PORTS) begin
    tb_error($sformatf("fan-out backlog not drained within %0d cycles", FANOUT_DRAIN));
  end

  // Figures
  worst      = 2.0;
  worst_port = 1;
  for (int port = 1; port < NUM_PORTS; port++) begin
    ratio = (offered_at[port] == 0) ? 0.0 : real'(beats_at[port]) / real'(offered_at[port]);
    $display("FIGURE: fan-out of 64-byte writes from port 0, port %0d %.2f%% of offered beats carry TLP bytes (%0d of %0d, %0d writes by cycle %0d)",
             port, ratio * 100.0, beats_at[port], offered_at[port], backlog[port], cycles_at[port]);
    if (ratio < worst) begin
      worst      = ratio;
      worst_port = port;
    end
  end
  $display("FIGURE: fan-out of 64-byte writes from port 0, worst port %0d %.2f%% of offered beats carry TLP bytes",
           worst_port, worst * 100.0);
  model_close(60000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int VC_LEAVE_TARGET = 5;
localparam int SHORT_SOURCE    = 1;
localparam int SHORT_TARGET    = 4;

// Cycles for the transmit path to pass on its 16 beats at the PHY rate
localparam int VC_TX_PATH_DRAIN = 40;

bit vc1_to_target;

// ============================================================================
// VC1 disabled and enabled again under traffic
// ============================================================================
// Ports 0 to 2 send VC0 and VC1 writes to ports 3, 5 and 6, and ports 1 and 2
// reads as well (port 0 keeps its tags for the host's requests), so the
// read engine of each target holds records of both VCs. VC1 of bridge 5 is
// disabled and enabled again. While it is disabled the partner of port 5 sees
// nothing on VC1 and VC0 traffic to it goes on. Entries queued on VC1 are
// held, so every TLP is delivered once. The partner of port 5 advertises two
// VC1 posted headers, so a credit charged twice would stop its VC1 stream, and
// once VC1 is initialized again the switch must use both.
task automatic vc_stream();
  int sources[3] = '{0, 1, 2};
  int targets[3] = '{3, 5, 6};
  while (port_streaming) begin
    foreach (sources[index]) begin
      int source;
      int target;
      int tc;
      source = sources[index];
      if (partners[source].tx_q.size() < 3) begin
        target = targets[$urandom_range(2)];
        tc     = $urandom_range(1) ? 7 : 0;
        if (target == VC_LEAVE_TARGET && !vc1_to_target) tc = 0;
        if (source != 0 && $urandom_range(3) == 0 && !(target == VC_LEAVE_TARGET && tc == 7)) begin
          partners[source].send(make_read(source, target, 1 + $urandom_range(15), tc));
        end else begin
          partners[source].send(make_write(source, target, 1 + $urandom_range(31), tc));
        end
      end
    end
    @(posedge clk);
  end
endtask

function automatic int count_tc(input int port, input int from, input int tc);
  int count;
  count = 0;
  for (int index = from; index < model_env.egress_log[port].size(); index++) begin
    if (model_env.egress_log[port][index].tc() == tc) count++;
  end
  return count;
endfunction

task automatic test_vc_leave_issue();
  int          mark;
  int          vc0_seen;
  int          vc1_seen;
  longint      cycle_mark;
  bit          ok;

  partners[VC_LEAVE_TARGET].set_credits(1, CLASS_P, 2, 8);
  bring_up(8'b0110_1111);
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Both VCs to every target
  port_streaming = 1'b1;
  vc1_to_target  = 1'b1;
  fork
    vc_stream();
  join_none
  wait_cycles(1500);

  // VC1 disabled on bridge 5; new TLPs to port 5 use TC0 only. The write has
  // acted when its completion arrives, and TLPs already in the transmit path
  // have left once it has drained.
  vc1_to_target = 1'b0;
  host_cfg_write(VC_LEAVE_TARGET, CFG_VC1_CTRL, {1'b0, 23'h0, VC1_TCS});
  wait_cycles(VC_TX_PATH_DRAIN);
  partners[VC_LEAVE_TARGET].vc1_enable = 1'b0;
  partners[VC_LEAVE_TARGET].leave_vc(1);
  $display("NOTE  port %0d: VC1 left at the partner at cycle %0d", VC_LEAVE_TARGET, cycle);
  mark       = model_env.egress_log[VC_LEAVE_TARGET].size();
  cycle_mark = cycle;
  wait_cycles(2500);
  vc0_seen = count_tc(VC_LEAVE_TARGET, mark, 0);
  vc1_seen = count_tc(VC_LEAVE_TARGET, mark, 7);
  $display("NOTE  port %0d: %0d VC0 and %0d VC1 TLPs sent in the %0d cycles VC1 was disabled",
           VC_LEAVE_TARGET, vc0_seen, vc1_seen, cycle - cycle_mark);
  if (vc0_seen == 0) tb_error("no VC0 TLP reached port 5 while its VC1 was disabled");
  if (vc1_seen != 0) tb_error($sformatf("%0d VC1 TLPs reached port 5 while VC1 was disabled",
                                        vc1_seen));

  // VC1 enabled again; the held entries leave on it
  mark = model_env.egress_log[VC_LEAVE_TARGET].size();
  host_cfg_write(VC_LEAVE_TARGET, CFG_VC1_CTRL, {1'b1, 23'h0, VC1_TCS});
  partners[VC_LEAVE_TARGET].vc1_enable = 1'b1;
  wait_links_active(8'(1 << VC_LEAVE_TARGET), 20000, ok);
  vc1_to_target = 1'b1;
  wait_cycles(2500);
  port_streaming = 1'b0;
  settle(40000);
  wait_cycles(500);
  $display("NOTE  port %0d: %0d VC1 TLPs sent after VC1 was enabled again", VC_LEAVE_TARGET,
           count_tc(VC_LEAVE_TARGET, mark, 7));

  // With the partner's VC1 posted credits all returned, exactly its two
  // posted headers are used while it withholds further credits
  partners[VC_LEAVE_TARGET].withhold[1][int'(CLASS_P)] = 1'b1;
  mark = model_env.egress_log[VC_LEAVE_TARGET].size();
  for (int index = 0; index < 6; index++) begin
    partners[0].send(make_write(0, VC_LEAVE_TARGET, 1, 7));
  end
  wait_cycles(2000);
  vc1_seen = count_tc(VC_LEAVE_TARGET, mark, 7);
  if (vc1_seen != 2) begin
    tb_error($sformatf("port %0d: %0d VC1 writes sent against two posted header credits",
                       VC_LEAVE_TARGET, vc1_seen));
  end
  partners[VC_LEAVE_TARGET].withhold[1][int'(CLASS_P)] = 1'b0;
  partners[VC_LEAVE_TARGET].release_held(1, CLASS_P);
  model_close(60000);
endtask

// ============================================================================
// Cut-through TLP ending early with its next TLP behind it
// ============================================================================
// Port 1 sends a 512-byte write that ends after a chosen number of DWs,
// nullified or with a bad LCRC, and the next TLP right behind it. The ingress
// is paced at one TLP beat in two to four, so that the egress of port 4 reads
// close behind. A copy already on
// port 4 is nullified, and none of its DWs past the written count carry data.
// The write is delivered once when the partner sends it whole. The partner
// inverts the tag of the short copy, which tells its copies at the egress from
// those of the whole write, which may be nullified on an underrun.
function automatic bit short_copy_ok(input dw_q_t frame, input gsw_tlp sent);
  return frame.size() >= 5 &&
         frame[2] == {sent.hdr[1][31:16], ~sent.hdr[1][15:8], sent.hdr[1][7:0]};
endfunction

task automatic check_short_copy(input dw_q_t frame, input int written);
  int dws;
  dws = frame.size() - 2;
  for (int index = written + 1; index < dws; index++) begin
    if (frame[1+index] != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h past the %0d DWs written",
                         SHORT_TARGET, index, frame[1+index], written));
      return;
    end
  end
endtask

task automatic test_egress_short_list();
  int unsigned cuts[6] = '{4, 11, 35, 67, 100, 126};
  int          copies;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[SHORT_TARGET].keep_nullified = 1'b1;
  copies = 0;

  foreach (cuts[index]) begin
    for (int attempt = 0; attempt < 6; attempt++) begin
      int     bad_lcrc;
      gsw_tlp first;
      int     frames_before;
      bad_lcrc                            = attempt % 2;
      partners[SHORT_SOURCE].tlp_beat_gap = 1 + attempt / 2;
      first                 = make_write(SHORT_SOURCE, SHORT_TARGET, 128);
      first.tx_truncate_dws = cuts[index];
      if (bad_lcrc != 0) first.tx_bad_lcrc = 1'b1;
      else first.tx_nullify = 1'b1;
      frames_before = partners[SHORT_TARGET].nullified_frames.size();
      partners[SHORT_SOURCE].send(first);
      partners[SHORT_SOURCE].send(make_write(SHORT_SOURCE, SHORT_TARGET,
                                                  1 + $urandom_range(127)));
      settle_errors();
      for (int frame = frames_before; frame < partners[SHORT_TARGET].nullified_frames.size();
           frame++) begin
        dw_q_t copy;
        copy = partners[SHORT_TARGET].nullified_frames[frame];
        if (short_copy_ok(copy, first)) begin
          check_short_copy(copy, cuts[index]);
          copies++;
        end
      end
    end
  end
  $display("NOTE  port %0d received %0d nullified copies of %0d writes ended early",
           SHORT_TARGET, copies, 6 * $size(cuts));
  if (copies == 0) tb_error("no write ended early was cut through to the egress");

  partners[SHORT_SOURCE].tlp_beat_gap = 0;
  random_traffic(200, 20);
  check_port_counters(60000);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int          WALK_ROUNDS       = 6;
localparam int          WALK_LONG_DWS     = 128;
localparam int          WALK_LONG_CREDITS = WALK_LONG_DWS / 4;
localparam int          WALK_VC1_BACKLOG  = 16;
localparam int          WALK_VC0_BACKLOG  = 12;
localparam int          WALK_VC1_BUILT    = 12;
localparam int          WALK_VC0_BUILT    = 4;
localparam int          WALK_VC1_AT_LEAVE = 4;
localparam int          WALK_ROUTE_MARGIN = 64;
localparam int          WALK_PATH_BEATS   = 16;
localparam int          WALK_HELD_CYCLES  = 140;
localparam int          WALK_HELD_LEAD    = 20;
localparam int          WALK_DISABLED     = 1500;
localparam int          WALK_COUNT_WAIT   = 2500;
localparam int          WALK_LIMIT        = 20000;
localparam int unsigned WALK_HALF_RATE    = 2222;
localparam int unsigned WALK_LINE_RATE    = 4444;

localparam int WALK_SOURCES[5]            = '{0, 1, 2, 4, 6};
localparam int WALK_VC1_HDR[WALK_ROUNDS]  = '{4, 8, 3, 6, 5, 7};
localparam int WALK_VC1_DATA[WALK_ROUNDS] = '{128, 192, 512, 192, 160, 224};

typedef enum int {
  WALK_STEADY,
  WALK_HELD,
  WALK_BURSTS
} walk_shape_e;

// Module variables, because a forked process may hold its own copy of a local
bit          walk_streaming;
bit          walk_vc1;
int          walk_target;
walk_shape_e walk_shape;
longint      walk_held_until;
int          walk_vc1_sent[NUM_PORTS];

// ============================================================================
// Traffic and link pace
// ============================================================================
// TLPs of one TC still owed at a port; optional ones count only when asked
function automatic int walk_owed(input int port, input int tc, input bit all = 1'b0);
  int count;
  count = 0;
  for (int index = 0; index < model_env.sb.pending[port].size(); index++) begin
    if ((all || !model_env.sb.pending[port][index].optional) &&
        int'(model_env.sb.pending[port][index].tc()) == tc) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void walk_send_long(input int source, input int target);
  partners[source].send(make_write(source, target, WALK_LONG_DWS, 7));
  walk_vc1_sent[target]++;
endfunction

// Five sources keep a backlog of 512-byte VC1 writes and VC0 writes of 64 to
// 512 bytes at the target
task automatic walk_stream();
  int source;
  int vc1_owed;
  int vc0_owed;
  while (walk_streaming) begin
    vc1_owed = walk_owed(walk_target, 7);
    vc0_owed = walk_owed(walk_target, 0);
    foreach (WALK_SOURCES[index]) begin
      source = WALK_SOURCES[index];
      if (partners[source].tx_q.size() < 2) begin
        if (walk_vc1 && vc1_owed < WALK_VC1_BACKLOG &&
            ($urandom_range(1) == 1 || vc0_owed >= WALK_VC0_BACKLOG)) begin
          walk_send_long(source, walk_target);
          vc1_owed++;
        end else if (vc0_owed < WALK_VC0_BACKLOG) begin
          partners[source].send(make_write(source, walk_target,
                                           16 + $urandom_range(WALK_LONG_DWS - 16)));
          vc0_owed++;
        end
      end
    end
    @(posedge clk);
  end
endtask

// PHY of the target at half the line rate, held, or in bursts of ready low
task automatic walk_shaper();
  bit     low;
  longint burst_end;
  low       = 1'b0;
  burst_end = 0;
  while (walk_streaming) begin
    case (walk_shape)
      WALK_STEADY: phys[walk_target].rate_num = WALK_HALF_RATE;
      WALK_HELD: begin
        phys[walk_target].rate_num = (longint'(cycle) < walk_held_until) ? 0 : WALK_HALF_RATE;
      end
      default: begin
        if (longint'(cycle) >= burst_end) begin
          low       = !low;
          burst_end = longint'(cycle) + 2 + $urandom_range(12);
        end
        phys[walk_target].rate_num = low ? 0 : WALK_LINE_RATE;
      end
    endcase
    @(posedge clk);
  end
endtask

// Every VC1 write sent to the port has been routed by the switch
task automatic walk_wait_routed(input int port);
  int mark;
  int delivered;
  int waited;
  mark      = model_env.egress_log[port].size();
  delivered = count_tc(port, 0, 7);
  waited    = 0;
  while (delivered + count_tc(port, mark, 7) + walk_owed(port, 7, 1'b1) <
         walk_vc1_sent[port] && waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: VC1 writes not all received in %0d cycles", port, waited));
  end
  wait_cycles(WALK_ROUTE_MARGIN);
endtask

task automatic walk_set_vc1(input int port, input bit enable, input bit management);
  if (management) begin
    err_cfg_write(port, CFG_VC1_CTRL, {enable, 23'h0, VC1_TCS}, 4'hF);
  end else begin
    host_cfg_write(port, CFG_VC1_CTRL, {enable, 23'h0, VC1_TCS});
  end
endtask

// ============================================================================
// One leave and return of VC1
// ============================================================================
// Rounds alternate between ports 5 and 3. The PHY of the target runs at half
// the line rate (round 0 and 3), is held for 140 cycles across the disable
// (rounds 1 and 4), or runs in bursts (rounds 2 and 5). The disable goes by
// configuration request or through the management window in turn.
task automatic walk_round(input int round);
  int              target;
  int              previous;
  int              variant;
  int              vc1_owed;
  int              vc0_owed;
  int              waited;
  int              mark;
  int              path_vc1;
  int              vc0_seen;
  int              vc1_seen;
  int              allowed;
  longint unsigned beats;
  longint unsigned disabled_at;
  longint unsigned nullified;
  logic [31:0]     status;
  bit              ok;

  target  = (round % 2 == 0) ? 5 : 3;
  variant = round % 3;
  if (walk_target != target) begin
    previous                = walk_target;
    walk_target             = target;
    phys[previous].rate_num = WALK_LINE_RATE;
  end
  walk_shape = (variant == 2) ? WALK_BURSTS : WALK_STEADY;
  walk_vc1   = 1'b1;

  // Backlog of both VCs
  waited = 0;
  while (!(walk_owed(target, 7) >= WALK_VC1_BUILT && walk_owed(target, 0) >= WALK_VC0_BUILT) &&
         waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: no backlog of both VCs in %0d cycles", target, waited));
    return;
  end

  // Last VC1 writes routed while VC1 is still enabled
  walk_vc1 = 1'b0;
  walk_wait_routed(target);
  wait_cycles(23 * round);
  if (variant == 1) begin
    walk_held_until = longint'(cycle) + WALK_HELD_CYCLES;
    walk_shape      = WALK_HELD;
    wait_cycles(WALK_HELD_LEAD);
  end

  // Disable
  vc1_owed  = walk_owed(target, 7);
  vc0_owed  = walk_owed(target, 0);
  nullified = partners[target].rx_nullified;
  if (vc1_owed < WALK_VC1_AT_LEAVE) begin
    tb_error($sformatf("port %0d: only %0d VC1 writes held when VC1 was disabled", target,
                       vc1_owed));
  end
  walk_set_vc1(target, 1'b0, variant == 1);
  disabled_at = cycle;
  beats       = phys[target].tx_tlp_beats;
  mark  = model_env.egress_log[target].size();
  axi_read(port_reg(target, 16'h0000), status);
  if (status[5]) tb_error($sformatf("port %0d: VC1_READY set after VC1 was disabled", target));

  // The partner drops VC1 once the transmit path has passed on what it held
  waited = 0;
  while (phys[target].tx_tlp_beats < beats + WALK_PATH_BEATS && waited < WALK_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: the PHY took %0d TLP beats in the %0d cycles after the disable",
                       target, phys[target].tx_tlp_beats - beats, waited));
  end
  @(posedge clk);
  @(negedge clk);
  partners[target].vc1_enable = 1'b0;
  partners[target].leave_vc(1);
  path_vc1 = count_tc(target, mark, 7);
  $display("NOTE  port %0d: VC1 disabled by cycle %0d with %0d VC1 and %0d VC0 writes held, left at the partner at cycle %0d, %0d VC1 writes from the transmit path",
           target, disabled_at, vc1_owed, vc0_owed, cycle, path_vc1);
  if (path_vc1 > 1) begin
    tb_error($sformatf("port %0d: %0d VC1 writes sent after VC1 was disabled", target,
                       path_vc1));
  end

  // VC0 goes on, nothing on VC1
  mark = model_env.egress_log[target].size();
  wait_cycles(WALK_DISABLED);
  walk_shape = WALK_STEADY;
  vc0_seen   = count_tc(target, mark, 0);
  vc1_seen   = count_tc(target, mark, 7);
  $display("NOTE  port %0d: %0d VC0 and %0d VC1 TLPs sent while VC1 was disabled, %0d nullified",
           target, vc0_seen, vc1_seen, partners[target].rx_nullified - nullified);
  if (vc0_seen == 0) tb_error($sformatf("port %0d: no VC0 TLP while VC1 was disabled", target));
  if (vc1_seen != 0) begin
    tb_error($sformatf("port %0d: %0d VC1 TLPs while VC1 was disabled", target, vc1_seen));
  end

  // VC1 initialized again on new credits, which the partner holds back
  allowed = WALK_VC1_HDR[round];
  if (WALK_VC1_DATA[round] / WALK_LONG_CREDITS < allowed) begin
    allowed = WALK_VC1_DATA[round] / WALK_LONG_CREDITS;
  end
  partners[target].set_credits(1, CLASS_P, WALK_VC1_HDR[round], WALK_VC1_DATA[round]);
  partners[target].withhold[1][int'(CLASS_P)] = 1'b1;
  mark = model_env.egress_log[target].size();
  walk_set_vc1(target, 1'b1, variant == 2);
  partners[target].vc1_enable = 1'b1;
  wait_links_active(8'(1 << target), WALK_LIMIT, ok);
  if (!ok) return;

  // The switch ends its VC1 init on the partner's InitFC2, which the slowed
  // PHY passes on after the partner has finished
  waited = 0;
  do begin
    axi_read(port_reg(target, 16'h0000), status);
    waited++;
  end while (!status[5] && waited < 200);
  if (!status[5]) tb_error($sformatf("port %0d: VC1_READY clear after VC1 returned", target));

  // Exactly the new credits are used
  for (int index = 0; index < allowed + 2; index++) begin
    walk_send_long(WALK_SOURCES[index % 5], target);
  end
  waited = 0;
  while (count_tc(target, mark, 7) < allowed && waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(WALK_COUNT_WAIT);
  vc1_seen = count_tc(target, mark, 7);
  $display("NOTE  port %0d: %0d VC1 writes sent on %0d posted header and %0d data credits",
           target, vc1_seen, WALK_VC1_HDR[round], WALK_VC1_DATA[round]);
  if (vc1_seen != allowed) begin
    tb_error($sformatf("port %0d: %0d VC1 writes sent after VC1 returned, %0d allowed", target,
                       vc1_seen, allowed));
  end
  partners[target].withhold[1][int'(CLASS_P)] = 1'b0;
  partners[target].release_held(1, CLASS_P);
endtask

// ============================================================================
// VC1 leave walk
// ============================================================================
// Six disables of VC1, three on port 5 and three on port 3, each while the
// read engine of the port holds VC1 writes issued and not started and one in
// transmission. Nothing may reach the partner on VC1 while it is disabled,
// except what the transmit path held, VC0 goes on, and once VC1 is
// initialized again exactly its new credits are used. Every write is
// delivered once.
task automatic test_vc_leave_walk();
  partners[5].set_credits(1, CLASS_P, 6, 6 * WALK_LONG_CREDITS);
  partners[3].set_credits(1, CLASS_P, 6, 6 * WALK_LONG_CREDITS);
  bring_up(8'hFF);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port < NUM_PORTS; port++) walk_vc1_sent[port] = 0;

  walk_target    = 5;
  walk_shape     = WALK_STEADY;
  walk_vc1       = 1'b1;
  walk_streaming = 1'b1;
  fork
    walk_stream();
    walk_shaper();
  join_none

  for (int round = 0; round < WALK_ROUNDS; round++) begin
    walk_round(round);
    if (error_count != 0) break;
  end

  walk_streaming = 1'b0;
  @(posedge clk);
  phys[3].rate_num = WALK_LINE_RATE;
  phys[5].rate_num = WALK_LINE_RATE;
  model_close(60000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int RATE_SOURCE       = 0;
localparam int RATE_TARGET       = 1;
localparam int RATE_BACKLOG      = 96;
localparam int RATE_MIN_TLPS     = 65;
localparam int RATE_CREDITS      = 120;
localparam int RATE_ISSUE_CYCLES = 5;
localparam int RATE_QUIET        = 500;
localparam int RATE_FILL_LIMIT   = 20000;
localparam int RATE_DRAIN_LIMIT  = 10000;

// ============================================================================
// Helpers
// ============================================================================
// Sequence DW, three-DW header, payload and LCRC, at the pacing of the PHY
// model, which is the x4 Gen4 rate of 0.547 beats a cycle
function automatic real rate_link_cycles(input int len_dw);
  int beats;
  beats = (1 + 3 + len_dw + 1 + 7) / 8;
  return real'(beats) * real'(phys[RATE_TARGET].rate_den) / real'(phys[RATE_TARGET].rate_num);
endfunction

function automatic int rate_hdr_left();
  return (partners[RATE_TARGET].ca_hdr[0][int'(CLASS_P)] -
          partners[RATE_TARGET].cr_hdr[0][int'(CLASS_P)]) & 'hFF;
endfunction

function automatic int rate_data_left();
  return (partners[RATE_TARGET].ca_data[0][int'(CLASS_P)] -
          partners[RATE_TARGET].cr_data[0][int'(CLASS_P)]) & 'hFFF;
endfunction

// ============================================================================
// Backlog
// ============================================================================
// The target partner stops returning posted credits. The source sends what
// the switch can still forward on the credits it holds, then the backlog,
// and the backlog stays queued behind the missing credits.
task automatic rate_fill(input int len_dw, output int backlog);
  int data_credits;
  int forwarded;
  int total;
  int sent;
  int delivered_start;
  int waited;

  data_credits = (len_dw + 3) / 4;
  partners[RATE_TARGET].withhold[0][int'(CLASS_P)] = 1'b1;
  forwarded = rate_hdr_left();
  if (rate_data_left() / data_credits < forwarded) forwarded = rate_data_left() / data_credits;
  total           = forwarded + RATE_BACKLOG;
  delivered_start = model_env.sb.delivered[RATE_TARGET];

  sent   = 0;
  waited = 0;
  while (waited < RATE_FILL_LIMIT &&
         !(sent == total && partners[RATE_SOURCE].idle() &&
           model_env.sb.delivered[RATE_TARGET] - delivered_start >= forwarded)) begin
    if (sent < total && partners[RATE_SOURCE].tx_q.size() < 8) begin
      partners[RATE_SOURCE].send(make_write(RATE_SOURCE, RATE_TARGET, len_dw));
      sent++;
    end
    @(posedge clk);
    waited++;
  end
  wait_cycles(RATE_QUIET);

  backlog = sent - partners[RATE_SOURCE].tx_q.size() -
            (model_env.sb.delivered[RATE_TARGET] - delivered_start);
  $display("NOTE  %0d-DW writes: %0d forwarded on the credits held, %0d queued in the switch",
           len_dw, model_env.sb.delivered[RATE_TARGET] - delivered_start, backlog);
  if (waited >= RATE_FILL_LIMIT) begin
    tb_error($sformatf("%0d-DW backlog not built within %0d cycles (%0d of %0d sent, %0d waiting at the source)",
                       len_dw, RATE_FILL_LIMIT, sent, total, partners[RATE_SOURCE].tx_q.size()));
  end
  if (backlog < RATE_MIN_TLPS) begin
    tb_error($sformatf("%0d-DW backlog of %0d writes, at least %0d needed", len_dw, backlog,
                       RATE_MIN_TLPS));
  end
endtask

// ============================================================================
// Drain
// ============================================================================
// The partner returns the held credits and enough more for the whole
// backlog in one UpdateFC, staying below half the header field. Starts are
// taken from the partner's receive times. The window may run one cycle over
// the limit, because a start waits for the PHY's next beat slot, which can
// be two cycles after the last.
task automatic rate_drain(input int len_dw, input int backlog);
  int     data_credits;
  int     waited;
  int     count;
  longint span;
  real    mean;
  real    limit;

  data_credits = (len_dw + 3) / 4;
  partners[RATE_TARGET].keep_rx = 1'b1;
  partners[RATE_TARGET].rx_q.delete();

  partners[RATE_TARGET].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[RATE_TARGET].held_hdr[0][int'(CLASS_P)] = RATE_CREDITS - rate_hdr_left();
  if (rate_data_left() + partners[RATE_TARGET].held_data[0][int'(CLASS_P)] <
      backlog * data_credits) begin
    partners[RATE_TARGET].held_data[0][int'(CLASS_P)] = backlog * data_credits - rate_data_left();
  end
  partners[RATE_TARGET].release_held(0, CLASS_P);

  waited = 0;
  while (waited < RATE_DRAIN_LIMIT && partners[RATE_TARGET].rx_q.size() < backlog) begin
    @(posedge clk);
    waited++;
  end
  count = partners[RATE_TARGET].rx_q.size();
  if (count < backlog) begin
    tb_error($sformatf("%0d of %0d queued %0d-DW writes left within %0d cycles", count, backlog,
                       len_dw, RATE_DRAIN_LIMIT));
  end
  if (count < 2) return;

  for (int index = 1; index < count; index++) begin
    if (partners[RATE_TARGET].rx_q[index].first_cycle <=
        partners[RATE_TARGET].rx_q[index-1].first_cycle) begin
      tb_error($sformatf("TLP %0d of the backlog started in cycle %0d, not after %0d", index,
                         partners[RATE_TARGET].rx_q[index].first_cycle,
                         partners[RATE_TARGET].rx_q[index-1].first_cycle));
    end
  end
  span  = partners[RATE_TARGET].rx_q[count-1].first_cycle -
          partners[RATE_TARGET].rx_q[0].first_cycle;
  mean  = real'(span) / real'(count - 1);
  limit = rate_link_cycles(len_dw);
  if (limit < real'(RATE_ISSUE_CYCLES)) limit = real'(RATE_ISSUE_CYCLES);
  $display("FIGURE: one queue draining %0d %0d-DW writes from port %0d to port %0d, one TLP start every %.2f cycles (%0d cycles for %0d gaps, limit %.2f, link time %.2f)",
           count, len_dw, RATE_SOURCE, RATE_TARGET, mean, span, count - 1, limit,
           rate_link_cycles(len_dw));
  if (real'(span) > limit * real'(count - 1) + 1.0) begin
    tb_error($sformatf("%0d-DW writes from one queue started every %.2f cycles, at most %.2f allowed",
                       len_dw, mean, limit));
  end
  partners[RATE_TARGET].rx_q.delete();
endtask

// ============================================================================
// One queue, small posted writes
// ============================================================================
task automatic test_queue_issue_rate();
  int backlog;

  bring_up();
  keep_received(1'b0);
  partners[RATE_SOURCE].keep_rx = 1'b0;

  rate_fill(1, backlog);
  rate_drain(1, backlog);
  rate_fill(16, backlog);
  rate_drain(16, backlog);
  model_close(60000);
endtask

// ============================================================================
// Settings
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
// Settings
// ============================================================================
localparam int CHASE_SOURCE        = 1;
localparam int CHASE_TARGET        = 4;
localparam int CHASE_NEIGHBOUR     = 2;
localparam int CHASE_ELSEWHERE     = 6;
localparam int CHASE_LENGTH        = 128;
localparam int CHASE_CELL_DWS      = 8;
localparam int CHASE_ENQUEUE_CELLS = 4;
localparam int CHASE_DELAY_MAX     = 40;
localparam int CHASE_DELAY_STEP    = 8;
localparam int CHASE_WARM_TLPS     = 64;

// Module variables, because a forked process may hold its own copy of a local
bit          chase_watching;
bit [31:0]   chase_tag_dw;
longint      chase_source_start;
longint      chase_source_end;
longint      chase_source_next;
longint      chase_egress_start;
longint      chase_egress_end;

// ============================================================================
// Buffer warm-up
// ============================================================================
// Every port sends 512-byte writes around the ring until the buffer has been
// written over about once, so that a stray read of a cell returns old payload
// rather than zeros.
task automatic chase_warm_buffer();
  int sent[NUM_PORTS];
  int done;

  foreach (sent[port]) sent[port] = 0;
  done = 0;
  while (done < NUM_PORTS) begin
    done = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sent[port] == CHASE_WARM_TLPS) begin
        done++;
      end else if (partners[port].tx_q.size() < 2) begin
        partners[port].send(make_write(port, (port + 1 + sent[port] % (NUM_PORTS - 1)) % NUM_PORTS,
                                       CHASE_LENGTH));
        sent[port]++;
      end
    end
    @(posedge clk);
  end
  settle(40000);
endtask

// ============================================================================
// Window watch
// ============================================================================
// The short copy is known by its inverted tag in the second header DW (lane 2
// of its first beat). The watch ends the source's pause once that beat has
// left, and records when the source ends the copy and starts its next TLP,
// and when the egress PHY takes the first and last beat of the copy.
task automatic chase_watch();
  bit source_open;
  bit egress_open;

  source_open = 1'b0;
  egress_open = 1'b0;
  while (chase_watching) begin
    @(posedge clk);

    // Source side
    if (phy_rx[CHASE_SOURCE].valid && phy_rx[CHASE_SOURCE].tlp_start) begin
      if (chase_source_end >= 0 && chase_source_next < 0) chase_source_next = cycle;
      if (phy_rx[CHASE_SOURCE].data[2] == chase_tag_dw && chase_source_end < 0) begin
        source_open        = 1'b1;
        chase_source_start = cycle;
      end
    end
    if (source_open && phy_rx[CHASE_SOURCE].valid && phy_rx[CHASE_SOURCE].tlp_end) begin
      source_open      = 1'b0;
      chase_source_end = cycle;
    end

    // Egress side
    if (phy_tx[CHASE_TARGET].valid === 1'b1 && phy_tx_ready[CHASE_TARGET] === 1'b1) begin
      if (phy_tx[CHASE_TARGET].tlp_start === 1'b1 &&
          phy_tx[CHASE_TARGET].data[2] === chase_tag_dw && chase_egress_start < 0) begin
        egress_open        = 1'b1;
        chase_egress_start = cycle;
      end
      if (egress_open && phy_tx[CHASE_TARGET].tlp_end === 1'b1) begin
        egress_open      = 1'b0;
        chase_egress_end = cycle;
      end
    end
  end
endtask

// ============================================================================
// Settle
// ============================================================================
// As settle, but a round ends at the first error, because a failing
// assertion repeats on every cycle and the later rounds add nothing.
task automatic chase_settle(input int unsigned timeout);
  int          errors_before;
  int unsigned waited;

  errors_before = error_count;
  waited        = 0;
  wait_cycles(20);
  while (waited < timeout && error_count == errors_before &&
         !(partners_quiet() && model_env.sb.total_outstanding() == 0)) begin
    @(posedge clk);
    waited++;
  end
  for (int index = 0; index < 100 && error_count == errors_before; index++) @(posedge clk);
endtask

// ============================================================================
// Copy check
// ============================================================================
// Up to the written count a DW of the nullified copy holds what the source
// sent, or zero once the copy has stopped carrying cells. Past it every DW is
// zero. The DW at the written count is where the source's LCRC arrived, which
// the ingress may have stored as data.
function automatic int chase_check_copy(input dw_q_t frame, input gsw_tlp sent,
                                        input int written);
  dw_q_t body;
  int    dws;
  int    faults;

  sent.to_dws(body);
  body[1][15:8] = ~body[1][15:8];
  dws           = frame.size() - 2;
  faults        = 0;
  if (dws > body.size()) begin
    tb_error($sformatf("port %0d: nullified copy of %0d DWs, the TLP has %0d", CHASE_TARGET, dws,
                       body.size()));
    faults++;
  end
  for (int index = 0; index < dws; index++) begin
    bit [31:0] value;
    value = frame[1+index];
    if (index < written && value != 32'h0 && value != body[index]) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h, sent %08h", CHASE_TARGET,
                         index, value, body[index]));
      faults++;
    end
    if (index > written && value != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h past the %0d DWs written",
                         CHASE_TARGET, index, value, written));
      faults++;
    end
    if (faults > 4) break;
  end
  return faults;
endfunction

// ============================================================================
// Short TLP chased by its egress
// ============================================================================
// Port 1 sends a 512-byte write to port 4 that ends in a chosen cell,
// nullified or with a bad LCRC, and its next TLPs right behind it. Each end
// cell and delay is run in three ways, which move the egress from the front
// of the ingress to behind it:
//   0  the source pauses for the delay after its fourth cell (after its first
//      beat when it ends sooner), so the egress has the write before it ends
//   1  port 2 sends a 512-byte write to port 4 first and the short write
//      follows after the delay, so it is read once the write ahead has been
//   2  as 0, and the PHY of port 4 holds ready low for the delay after the
//      first start of the round
task automatic chase_round(input int end_cell, input int delay, input int mix, input int round,
                           inout int copies, inout longint closest);
  gsw_tlp short_write;
  int     written;
  int     frames_before;

  // The inverted tag of the short copy must not be the tag of the writes after it
  do begin
    short_write = make_write(CHASE_SOURCE, CHASE_TARGET, CHASE_LENGTH);
  end while (((~short_write.tag() - short_write.tag()) & 8'hFF) < 8);
  written = short_write.hdr_dws() + CHASE_CELL_DWS * (end_cell - 1) + 1 +
            (round * 3) % CHASE_CELL_DWS;
  short_write.tx_truncate_dws = written;
  if (round % 2 == 0) short_write.tx_nullify = 1'b1;
  else short_write.tx_bad_lcrc = 1'b1;

  chase_tag_dw = {short_write.hdr[1][31:16], ~short_write.hdr[1][15:8], short_write.hdr[1][7:0]};
  chase_source_start = -1;
  chase_source_end   = -1;
  chase_source_next  = -1;
  chase_egress_start = -1;
  chase_egress_end   = -1;
  chase_watching     = 1'b1;
  fork
    chase_watch();
  join_none

  frames_before = partners[CHASE_TARGET].nullified_frames.size();
  if (mix == 2) begin
    phys[CHASE_TARGET].tx_gap_cycles = delay;
    phys[CHASE_TARGET].tx_gap_arm    = 1'b1;
  end
  if (mix == 1) begin
    partners[CHASE_NEIGHBOUR].send(make_write(CHASE_NEIGHBOUR, CHASE_TARGET, CHASE_LENGTH));
    wait_cycles(delay);
  end else begin
    partners[CHASE_SOURCE].tx_pause_dws    = end_cell > CHASE_ENQUEUE_CELLS ?
        1 + short_write.hdr_dws() + CHASE_CELL_DWS * CHASE_ENQUEUE_CELLS : 1;
    partners[CHASE_SOURCE].tx_pause_cycles = delay * phys[CHASE_SOURCE].rate_num /
                                             phys[CHASE_SOURCE].rate_den;
  end

  // Short write and the TLPs behind it
  partners[CHASE_SOURCE].send(short_write);
  partners[CHASE_SOURCE].send(make_write(CHASE_SOURCE, CHASE_TARGET, 1 + $urandom_range(127)));
  partners[CHASE_SOURCE].send(make_write(CHASE_SOURCE, CHASE_ELSEWHERE, 1 + $urandom_range(127)));
  chase_settle(20000);
  chase_watching                = 1'b0;
  phys[CHASE_TARGET].tx_gap_arm = 1'b0;
  wait_cycles(2);

  for (int frame = frames_before; frame < partners[CHASE_TARGET].nullified_frames.size();
       frame++) begin
    dw_q_t copy;
    copy = partners[CHASE_TARGET].nullified_frames[frame];
    if (copy.size() >= 5 && copy[2] == chase_tag_dw) begin
      void'(chase_check_copy(copy, short_write, written));
      copies++;
    end
  end
  $display("NOTE  round %0d: cell %0d, delay %0d, mode %0d, %s: source %0d to %0d, next TLP %0d, egress %0d to %0d",
           round, end_cell, delay, mix, round % 2 == 0 ? "nullified" : "bad LCRC", chase_source_start, chase_source_end, chase_source_next,
           chase_egress_start, chase_egress_end);
  if (chase_egress_start >= 0 && chase_source_end >= 0 &&
      (closest < 0 || chase_egress_start - chase_source_end < closest)) begin
    closest = chase_egress_start - chase_source_end;
  end
endtask

task automatic test_short_list_chase();
  int     end_cells[6] = '{15, 12, 7, 5, 3, 1};
  int     copies;
  longint closest;
  int     round;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[CHASE_TARGET].keep_nullified = 1'b1;
  chase_warm_buffer();

  copies  = 0;
  closest = -1;
  round   = 0;
  foreach (end_cells[index]) begin
    int end_cell;
    end_cell = end_cells[index];
    for (int delay = 0; delay <= CHASE_DELAY_MAX; delay += CHASE_DELAY_STEP) begin
      for (int mix = 0; mix < 3; mix++) begin
        if (error_count == 0) chase_round(end_cell, delay, mix, round, copies, closest);
        round++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  port %0d received %0d nullified copies of %0d writes ended early", CHASE_TARGET,
           copies, round);
  $display("NOTE  closest egress start of a short copy: %0d cycles after its ingress end", closest);
  if (copies == 0) tb_error("no write ended early was cut through to the egress");

  random_traffic(200, 20);
  check_port_counters(60000);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int EDGE_SOURCE    = 1;
localparam int EDGE_TARGET    = 4;
localparam int EDGE_ELSEWHERE = 6;
localparam int EDGE_NEIGHBOUR = 2;
localparam int EDGE_LENGTH    = 128;
localparam int EDGE_HDR_DWS   = 3;
localparam int EDGE_CELL_DWS  = 8;
localparam int EDGE_CELLS     = 15;

// ============================================================================
// Cut write and its followers
// ============================================================================
// Port 1 sends a 512-byte write to port 4 that ends after the given number of
// TLP DWs, with a bad LCRC or nullified, and two whole writes right behind it
// (to port 4 and port 6). The partner replays the cut write after the Nak, or
// sends it whole as its next frame when nullified, so the scoreboard owes
// every write exactly once.
task automatic edge_round(input int written, input bit nullify,
                          input int near_length = 1 + $urandom_range(127),
                          input int far_length = 1 + $urandom_range(127));
  gsw_tlp cut_write;

  cut_write = make_write(EDGE_SOURCE, EDGE_TARGET, EDGE_LENGTH);
  cut_write.tx_truncate_dws = written;
  if (nullify) cut_write.tx_nullify = 1'b1;
  else cut_write.tx_bad_lcrc = 1'b1;

  partners[EDGE_SOURCE].send(cut_write);
  partners[EDGE_SOURCE].send(make_write(EDGE_SOURCE, EDGE_TARGET, near_length));
  partners[EDGE_SOURCE].send(make_write(EDGE_SOURCE, EDGE_ELSEWHERE, far_length));
  chase_settle(20000);
  wait_cycles(2);
  $display("NOTE  cut after %0d DWs, %s, cycle %0d, errors %0d", written,
           nullify ? "nullified" : "bad LCRC", cycle, error_count);
endtask

// ============================================================================
// Cell edge sweep
// ============================================================================
// The two opening rounds broke the ingress write path of port 1 at seed 146:
// a bad LCRC after two whole payload cells (19 DWs), then a copy nullified
// after 22 DWs behind two short writes from port 2 to port 4. Their lengths
// are fixed because the fault needs this exact order of cells. The sweep then
// cuts one DW before, at and after the end of each payload cell, first with
// a bad LCRC and then nullified.
task automatic test_lcrc_cell_edge();
  int rounds;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  chase_warm_buffer();

  // Opening rounds
  edge_round(EDGE_HDR_DWS + 2 * EDGE_CELL_DWS, 1'b0, 80, 115);
  partners[EDGE_NEIGHBOUR].send(make_write(EDGE_NEIGHBOUR, EDGE_TARGET, 15));
  partners[EDGE_NEIGHBOUR].send(make_write(EDGE_NEIGHBOUR, EDGE_TARGET, 3));
  @(posedge clk);
  edge_round(EDGE_HDR_DWS + 2 * EDGE_CELL_DWS + 3, 1'b1, 100, 83);
  rounds = 2;

  // Sweep
  for (int pass = 0; pass < 2; pass++) begin
    for (int end_cell = 1; end_cell <= EDGE_CELLS; end_cell++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        if (error_count != 0) return;
        edge_round(EDGE_HDR_DWS + EDGE_CELL_DWS * end_cell + offset, pass == 1);
        rounds++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  %0d cut writes from port %0d to port %0d", rounds, EDGE_SOURCE, EDGE_TARGET);
  check_port_counters(60000);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Settings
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
// Settings
// ============================================================================
localparam int PAIR_SOURCE       = 1;
localparam int PAIR_TARGET       = 4;
localparam int PAIR_NEIGHBOUR    = 2;
localparam int PAIR_ELSEWHERE    = 6;
localparam int PAIR_LENGTH       = 128;
localparam int PAIR_CELL_DWS     = 8;
localparam int PAIR_MAX_SHORT    = 4;
localparam int PAIR_LEAD_TLPS    = 12;
localparam int PAIR_HOLD         = 420;
localparam int PAIR_TAG_GAP      = 24;

// Cycles from the last beat of a TLP at its ingress to the end of its list,
// taken generously from the first two stages of the main path
localparam int PAIR_CLOSE_MARGIN = 20;

typedef enum int {
  PAIR_DROPPED,
  PAIR_RESENT,
  PAIR_BAD_LCRC
} pair_kind_e;

// Module variables, because a forked process may hold its own copy of a local
bit          pair_running;
int          pair_count;
gsw_tlp      pair_short[PAIR_MAX_SHORT];
pair_kind_e  pair_kind[PAIR_MAX_SHORT];
bit [31:0]   pair_tag_dw[PAIR_MAX_SHORT];
longint      pair_open[PAIR_MAX_SHORT];
longint      pair_close[PAIR_MAX_SHORT];
longint      pair_egress[PAIR_MAX_SHORT];
longint      pair_lead_ends[$];
longint      pair_target_ends[$];

// ============================================================================
// Pacing of the busy egress
// ============================================================================
// The PHY of the target holds ready low for the hold after the first TLP
// start of the round, and for the gap after every later start, so the
// records of the read engine stay full behind a long TLP at its head.
task automatic pair_pace(input int gap);
  phys[PAIR_TARGET].tx_gap_cycles = PAIR_HOLD;
  phys[PAIR_TARGET].tx_gap_arm    = 1'b1;
  while (pair_running) begin
    @(posedge clk);
    if (!phys[PAIR_TARGET].tx_gap_arm) begin
      phys[PAIR_TARGET].tx_gap_cycles = gap;
      phys[PAIR_TARGET].tx_gap_arm    = 1'b1;
    end
  end
  phys[PAIR_TARGET].tx_gap_arm = 1'b0;
endtask

// ============================================================================
// Dropped copies
// ============================================================================
// A dropped short TLP is taken off the partner's queue once its nullified
// copy has begun, so the source starts its next TLP right behind the copy
// instead of sending it whole. The check runs on the falling edge, between
// the partner's steps, so it always lands before the next frame starts.
task automatic pair_drop_watch();
  while (pair_running) begin
    @(negedge clk);
    if (partners[PAIR_SOURCE].tx_q.size() != 0) begin
      for (int index = 0; index < pair_count; index++) begin
        if (pair_kind[index] == PAIR_DROPPED &&
            partners[PAIR_SOURCE].tx_q[0] == pair_short[index] &&
            !pair_short[index].tx_nullify) begin
          partners[PAIR_SOURCE].tx_q.delete(0);
          break;
        end
      end
    end
  end
endtask

// ============================================================================
// Window watch
// ============================================================================
// Records when each short TLP starts and ends at the source, when the long
// writes of port 2 end at their ingress, and when TLPs and short copies are
// taken by the target's PHY.
task automatic pair_watch();
  int open_short;

  open_short = -1;
  while (pair_running) begin
    @(posedge clk);

    // Source side
    if (phy_rx[PAIR_SOURCE].valid && phy_rx[PAIR_SOURCE].tlp_start) begin
      for (int index = 0; index < pair_count; index++) begin
        if (phy_rx[PAIR_SOURCE].data[2] == pair_tag_dw[index] && pair_close[index] < 0) begin
          open_short       = index;
          pair_open[index] = cycle;
        end
      end
    end
    if (open_short >= 0 && phy_rx[PAIR_SOURCE].valid && phy_rx[PAIR_SOURCE].tlp_end) begin
      pair_close[open_short] = cycle;
      open_short             = -1;
    end
    if (phy_rx[PAIR_NEIGHBOUR].valid && phy_rx[PAIR_NEIGHBOUR].tlp_end) begin
      pair_lead_ends.push_back(cycle);
    end

    // Egress side
    if (phy_tx[PAIR_TARGET].valid === 1'b1 && phy_tx_ready[PAIR_TARGET] === 1'b1) begin
      if (phy_tx[PAIR_TARGET].tlp_start === 1'b1) begin
        for (int index = 0; index < pair_count; index++) begin
          if (phy_tx[PAIR_TARGET].data[2] === pair_tag_dw[index] && pair_egress[index] < 0) begin
            pair_egress[index] = cycle;
          end
        end
      end
      if (phy_tx[PAIR_TARGET].tlp_end === 1'b1) pair_target_ends.push_back(cycle);
    end
  end
endtask

// ============================================================================
// Copy check
// ============================================================================
// A nullified copy carries what the source sent up to the written count, or
// zero once it has stopped carrying cells, and zero past that count. The DW
// at the written count held the source's LCRC, which the ingress may have
// stored as data.
function automatic int pair_check_copy(input int port, input dw_q_t frame, input gsw_tlp sent,
                                       input int written);
  dw_q_t body;
  int    dws;
  int    faults;

  sent.to_dws(body);
  body[1][15:8] = ~body[1][15:8];
  dws           = frame.size() - 2;
  faults        = 0;
  if (dws > body.size()) begin
    tb_error($sformatf("port %0d: nullified copy of %0d DWs, the TLP has %0d", port, dws,
                       body.size()));
    faults++;
  end
  for (int index = 0; index < dws && faults <= 4; index++) begin
    bit [31:0] value;
    value = frame[1+index];
    if (index < written && value != 32'h0 && value != body[index]) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h, sent %08h", port, index,
                         value, body[index]));
      faults++;
    end
    if (index > written && value != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h past the %0d DWs written",
                         port, index, value, written));
      faults++;
    end
  end
  return faults;
endfunction

// The tag of a short TLP is inverted in its copies, and the inverted tag must
// stay clear of the tags of the source's other TLPs in the round
function automatic gsw_tlp pair_make_short(input int target, input int length);
  gsw_tlp tlp;
  do begin
    tlp = make_write(PAIR_SOURCE, target, length);
  end while (((~tlp.tag() - tlp.tag()) & 8'hFF) < PAIR_TAG_GAP ||
             ((tlp.tag() - ~tlp.tag()) & 8'hFF) < PAIR_TAG_GAP);
  return tlp;
endfunction

// ============================================================================
// Round
// ============================================================================
// Port 2 sends twelve 512-byte writes to port 4, whose PHY holds ready low
// after the first start and then leaves a gap after every start. After the
// delay, port 1 sends its short TLPs back to back: the first a 512-byte write
// to port 4, the later ones 512, 384 or 256 bytes to port 4 or port 6, each
// ended in its own cell. A short TLP is nullified and dropped, nullified and
// sent whole as the next frame, or (the last one only) cut with a bad LCRC and
// replayed after the Nak. Whole writes from port 1 follow. With the longer
// delays the first short TLP is issued behind a full read engine, and chased
// once the source has closed the later short lists.
task automatic pair_round(input int shorts, input int first_cell, input int gap,
                          input int delay, input int round, inout int copies,
                          inout int windows);
  int     written[PAIR_MAX_SHORT];
  int     targets[PAIR_MAX_SHORT];
  int     frames_before[NUM_PORTS];
  int     lead_before;
  int     ended_before;
  bit     held;

  // Short TLPs
  pair_count = shorts;
  for (int index = 0; index < shorts; index++) begin
    int length;
    int cells;
    int end_cell;
    length  = (index == 0) ? PAIR_LENGTH : PAIR_LENGTH - 32 * ((round + index) % 3);
    cells   = length / PAIR_CELL_DWS;
    targets[index] = (index == 0 || (round + index) % 2 == 0) ? PAIR_TARGET : PAIR_ELSEWHERE;
    end_cell = (index == 0) ? first_cell : 1 + (first_cell + 5 * index + round) % (cells - 1);
    pair_short[index] = pair_make_short(targets[index], length);
    written[index] = pair_short[index].hdr_dws() + PAIR_CELL_DWS * (end_cell - 1) + 1 +
                     (round * 3 + index * 5) % PAIR_CELL_DWS;
    pair_short[index].tx_truncate_dws = written[index];
    if (index == shorts - 1 && round % 3 == 2) pair_kind[index] = PAIR_BAD_LCRC;
    else pair_kind[index] = pair_kind_e'((round + index) % 2);
    if (pair_kind[index] == PAIR_BAD_LCRC) pair_short[index].tx_bad_lcrc = 1'b1;
    else pair_short[index].tx_nullify = 1'b1;
    pair_tag_dw[index] = {pair_short[index].hdr[1][31:16], ~pair_short[index].hdr[1][15:8],
                          pair_short[index].hdr[1][7:0]};
    pair_open[index]   = -1;
    pair_close[index]  = -1;
    pair_egress[index] = -1;
  end
  pair_lead_ends.delete();
  pair_target_ends.delete();
  foreach (frames_before[port]) frames_before[port] = partners[port].nullified_frames.size();

  pair_running = 1'b1;
  fork
    pair_pace(gap);
    pair_drop_watch();
    pair_watch();
  join_none

  // Long writes ahead, then the short TLPs and whole writes behind them
  for (int index = 0; index < PAIR_LEAD_TLPS; index++) begin
    partners[PAIR_NEIGHBOUR].send(make_write(PAIR_NEIGHBOUR, PAIR_TARGET, PAIR_LENGTH));
  end
  wait_cycles(delay);
  for (int index = 0; index < shorts; index++) partners[PAIR_SOURCE].send(pair_short[index]);
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_TARGET,
                                        1 + $urandom_range(PAIR_LENGTH - 1)));
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_ELSEWHERE,
                                        1 + $urandom_range(PAIR_LENGTH - 1)));
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_TARGET, PAIR_LENGTH));
  chase_settle(40000);
  pair_running = 1'b0;
  wait_cycles(2);

  // Copies of the short TLPs
  for (int index = 0; index < shorts; index++) begin
    int port;
    port = targets[index];
    for (int frame = frames_before[port]; frame < partners[port].nullified_frames.size();
         frame++) begin
      dw_q_t copy;
      copy = partners[port].nullified_frames[frame];
      if (copy.size() >= 5 && copy[2] == pair_tag_dw[index]) begin
        void'(pair_check_copy(port, copy, pair_short[index], written[index]));
        copies++;
      end
    end
  end

  // The read engine holds eight records, so a first short TLP that starts
  // after nine long writes have ended at their ingress sits ninth or later.
  // The transmit path holds up to one long TLP that its head handed on, so
  // with at most two TLPs ended at the target before the last close, the
  // first short TLP was still beyond the head and the four records after it.
  lead_before = 0;
  foreach (pair_lead_ends[index]) begin
    if (pair_lead_ends[index] < pair_open[0]) lead_before++;
  end
  ended_before = 0;
  foreach (pair_target_ends[index]) begin
    if (pair_target_ends[index] <= pair_close[shorts-1] + PAIR_CLOSE_MARGIN) ended_before++;
  end
  held = pair_close[shorts-1] >= 0 && lead_before >= 9 && ended_before <= 2;
  if (held) windows++;
  $display("NOTE  round %0d: %0d short, first cell %0d, gap %0d, delay %0d: source %0d to %0d, %0d long writes in, %0d TLPs out by the last close, first copy out %0d%s",
           round, shorts, first_cell, gap, delay, pair_open[0], pair_close[shorts-1],
           lead_before, ended_before, pair_egress[0], held ? ", held" : "");
endtask

// ============================================================================
// Sweep
// ============================================================================
task automatic test_short_list_pair();
  int first_cells[7] = '{15, 9, 5, 12, 3, 7, 1};
  int gaps[3]        = '{6, 30, 70};
  int delays[4]      = '{20, 120, 300, 340};
  int copies;
  int windows;
  int round;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[PAIR_TARGET].keep_nullified    = 1'b1;
  partners[PAIR_ELSEWHERE].keep_nullified = 1'b1;
  chase_warm_buffer();

  copies  = 0;
  windows = 0;
  round   = 0;
  for (int shorts = 2; shorts <= PAIR_MAX_SHORT; shorts++) begin
    foreach (gaps[gap]) begin
      foreach (delays[delay]) begin
        if (error_count == 0) begin
          pair_round(shorts, first_cells[round % $size(first_cells)], gaps[gap], delays[delay],
                     round, copies, windows);
        end
        round++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  %0d rounds, %0d held the first short TLP past the head and four records at the last close, %0d short copies seen",
           round, windows, copies);
  if (windows == 0) tb_error("no round held the first short TLP back until the last close");

  random_traffic(200, 20);
  check_port_counters(60000);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_egress_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "egress_linkdown_cut":  `GSW_TEST(test_egress_linkdown_cut())
    "lcrc_cut_through":     `GSW_TEST(test_lcrc_cut_through())
    "ingress_linkdown_cut": `GSW_TEST(test_ingress_linkdown_cut())
    "port_arb_weights":     `GSW_TEST(test_port_arb_weights())
    "stream_1dw":           `GSW_TEST(test_stream_1dw())
    "fanout_64b":           `GSW_TEST(test_fanout_64b())
    "vc_leave_issue":       `GSW_TEST(test_vc_leave_issue())
    "egress_short_list":    `GSW_TEST(test_egress_short_list())
    "vc_leave_walk":        `GSW_TEST(test_vc_leave_walk())
    "queue_issue_rate":     `GSW_TEST(test_queue_issue_rate())
    "underrun_backlog":     `GSW_TEST(test_underrun_backlog())
    "short_list_chase":     `GSW_TEST(test_short_list_chase())
    "lcrc_cell_edge":       `GSW_TEST(test_lcrc_cell_edge())
    "rewind_fetch":         `GSW_TEST(test_rewind_fetch())
    "short_list_pair":      `GSW_TEST(test_short_list_pair())
    default:                found = 1'b0;
  endcase
endtask

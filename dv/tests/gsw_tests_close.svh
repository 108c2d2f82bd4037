// ============================================================================
// gsw_tests_close.svh : issue rate figures and the shared credit check
// ============================================================================

localparam int CLOSE_STREAM_WARMUP  = 2000;
localparam int CLOSE_STREAM_CYCLES  = 20000;
localparam int CLOSE_FANOUT_QUIET   = 600;
localparam int CLOSE_FANOUT_LIMIT   = 20000;
localparam int CLOSE_FANOUT_DRAIN   = 20000;

// ============================================================================
// Helpers
// ============================================================================
function automatic real close_ratio(input int port);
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

  for (int step = 0; step < CLOSE_STREAM_WARMUP + CLOSE_STREAM_CYCLES; step++) begin
    if (step == CLOSE_STREAM_WARMUP) begin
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

  ratio = close_ratio(TARGET);
  $display("NOTE  port %0d: %0d TLPs received from the partner in %0d cycles", SOURCE, rx_tlps,
           CLOSE_STREAM_CYCLES);
  $display("NOTE  port %0d: %0d TLP beats of %0d offered, %0d TLPs", TARGET,
           model_env.tlp_beats[TARGET], model_env.offered_beats[TARGET],
           model_env.tlps_sent[TARGET]);
  $display("FIGURE: one-DW write stream from port %0d to port %0d, %.2f%% of offered beats carry TLP bytes (one TLP every %.2f cycles)",
           SOURCE, TARGET, ratio * 100.0,
           (model_env.tlps_sent[TARGET] == 0) ? 0.0 :
           real'(CLOSE_STREAM_CYCLES) / real'(model_env.tlps_sent[TARGET]));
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
  while (quiet < CLOSE_FANOUT_QUIET && waited < CLOSE_FANOUT_LIMIT) begin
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
  while (done_count < NUM_DS_PORTS && waited < CLOSE_FANOUT_DRAIN) begin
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
    tb_error($sformatf("fan-out backlog not drained within %0d cycles", CLOSE_FANOUT_DRAIN));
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
// Worked example with requests from every drive
// ============================================================================
// The host advertises 0x66 non-posted header credits and releases none until
// asked, while the seven drives send one-DW reads to it in turn. Requests of
// different queues then meet the credit check of port 0 in consecutive
// cycles. Request 102 must go out and request 103 must wait for the UpdateFC.
task automatic test_credit_example_sources();
  localparam int TOTAL = 112;
  int delivered_start;
  int seen;

  partners[0].set_worked_example();
  bring_up();
  partners[0].auto_complete = 1'b0;
  keep_received(1'b0);
  delivered_start = model_env.sb.delivered[0];

  for (int count = 0; count < TOTAL; count++) begin
    int source;
    source = 1 + count % NUM_DS_PORTS;
    partners[source].send(make_read(source, 0, 1));
  end
  for (int waited = 0; waited < 20000 && model_env.sb.delivered[0] - delivered_start < 'h66; waited++) begin
    @(posedge clk);
  end
  wait_cycles(3000);
  seen = model_env.sb.delivered[0] - delivered_start;
  $display("FIGURE: worked example at port 0 with reads from seven ports, %0d requests sent on 0x66 credits before UpdateFC",
           seen);
  if (seen != 'h66) begin
    tb_error($sformatf("port 0 received %0d non-posted requests on 0x66 credits, expected 102",
                       seen));
  end

  partners[0].withhold[0][int'(CLASS_NP)] = 1'b0;
  partners[0].release_held(0, CLASS_NP);
  settle(20000);
  if (model_env.sb.delivered[0] - delivered_start != TOTAL) begin
    tb_error($sformatf("port 0 received %0d requests after the UpdateFC, expected %0d",
                       model_env.sb.delivered[0] - delivered_start, TOTAL));
  end
  model_close();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_close_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "stream_1dw": `GSW_TEST(test_stream_1dw())
    "fanout_64b": `GSW_TEST(test_fanout_64b())
    "credit_example_sources": `GSW_TEST(test_credit_example_sources())
    default:      found = 1'b0;
  endcase
endtask

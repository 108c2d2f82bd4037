// ============================================================================
// gsw_tests_traffic.svh : top-level throughput, latency and random traffic tests
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Target measurements
// ============================================================================
function automatic longint delivered_dws();
  longint total;
  total = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    total += model_env.tlp_dws_sent[port];
  end
  return total;
endfunction

task automatic test_throughput();
  real worst;
  int  worst_port;
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx     = 1'b0;
  model_env.keep_egress   = 1'b0;
  permutation_load(4000);
  model_env.clear_figures();
  model_env.measuring = 1'b1;
  permutation_load(20000);
  model_env.measuring = 1'b0;
  worst = worst_utilisation(worst_port);
  for (int port = 0; port < NUM_PORTS; port++) begin
    $display("NOTE  port %0d: %0d TLP beats of %0d offered, %0d TLPs", port,
             model_env.tlp_beats[port], model_env.offered_beats[port], model_env.tlps_sent[port]);
  end
  $display("FIGURE: throughput %.2f%% of offered beats carry TLP bytes (worst port %0d, target 97%%)",
           worst * 100.0, worst_port);
  if (worst < 0.97) begin
    tb_error($sformatf("port %0d carried TLP bytes on %.2f%% of offered beats, target 97%%",
                       worst_port, worst * 100.0));
  end
  model_close(60000);
endtask

// The same permutation with 64-byte writes, where the issue rate of one queue
// shows. It has no target and fails only on a checker error.
task automatic test_throughput_64b();
  real worst;
  int  worst_port;
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx   = 1'b0;
  model_env.keep_egress = 1'b0;
  for (int unsigned step = 0; step < 24000; step++) begin
    if (step == 4000) begin
      model_env.clear_figures();
      model_env.measuring = 1'b1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partners[port].tx_q.size() < 4) begin
        partners[port].send(make_write(port, (port + 1) % NUM_PORTS, 16));
      end
    end
    @(posedge clk);
  end
  model_env.measuring = 1'b0;

  worst = worst_utilisation(worst_port);
  for (int port = 0; port < NUM_PORTS; port++) begin
    $display("NOTE  port %0d: %0d TLP beats of %0d offered, %0d TLPs", port,
             model_env.tlp_beats[port], model_env.offered_beats[port], model_env.tlps_sent[port]);
  end
  $display("FIGURE: throughput with 64-byte writes %.2f%% of offered beats carry TLP bytes (worst port %0d)",
           worst * 100.0, worst_port);
  model_close(60000);
endtask

// Worst zero-load latency of one payload size over six port pairs, each
// started at three points of the source link's beat pacing
task automatic zero_load_latency(input int payload_dws, input bit digest, output longint worst);
  int sources[6] = '{0, 0, 0, 3, 6, 2};
  int targets[6] = '{1, 4, 7, 0, 0, 5};
  worst = 0;
  foreach (sources[pair]) begin
    for (int phase = 0; phase < 3; phase++) begin
      gsw_tlp write;
      longint latency;
      int     source;
      int     target;
      source = sources[pair];
      target = targets[pair];
      wait_partners_idle('1, 4000, idle_reached);
      wait_cycles(400);

      // Start phase
      // Send a set number of cycles after a beat slot of the source link,
      // so that each pass meets the pacing of both links at another point.
      do @(posedge clk); while (phy_tx_ready[source] !== 1'b1);
      wait_cycles(phase);

      model_env.clear_figures();
      model_env.measuring = 1'b1;
      write = make_write(source, target, payload_dws);
      if (digest) write = with_digest(write, {16'hD1D0, 8'(pair), 8'(phase)});
      partners[source].send(write);
      wait_delivered(target, model_env.sb.delivered[target] + 1, 2000);
      model_env.measuring = 1'b0;
      latency = model_env.first_tx_cycle[target] - model_env.first_rx_cycle[source];
      if (model_env.first_tx_cycle[target] < 0 || model_env.first_rx_cycle[source] < 0) begin
        tb_error($sformatf("no TLP seen from port %0d to port %0d", source, target));
        latency = 1_000_000;
      end
      $display("NOTE  %0d bytes%s, port %0d to port %0d, phase %0d: first egress beat %0d cycles after the first ingress beat",
               payload_dws * 4, digest ? " with digest" : "", source, target, phase, latency);
      if (latency > worst) worst = latency;
    end
  end
endtask

task automatic latency_sizes(input bit digest);
  int     payload_dws[4] = '{1, 16, 64, 128};
  string  kind;
  longint worst;
  kind = digest ? "-byte payloads and a digest" : "-byte payloads";
  bring_up();
  keep_received(1'b0);
  worst = 0;
  foreach (payload_dws[size]) begin
    longint size_worst;
    zero_load_latency(payload_dws[size], digest, size_worst);
    $display("FIGURE: zero-load latency %0d cycles worst case with %0d%s (target 48)",
             size_worst, payload_dws[size] * 4, kind);
    if (size_worst > 48) begin
      tb_error($sformatf("zero-load latency %0d cycles with %0d%s, target 48",
                         size_worst, payload_dws[size] * 4, kind));
    end
    if (size_worst > worst) worst = size_worst;
  end
  $display("FIGURE: zero-load latency %0d cycles worst case%s (target 48)", worst,
           digest ? " with a digest" : "");
  model_close();
endtask

// The same permutation without and with one bad LCRC in 1,000 TLPs on every port
task automatic test_lcrc_throughput();
  longint clean;
  longint errored;
  real    ratio;
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx   = 1'b0;
  model_env.keep_egress = 1'b0;

  permutation_load(3000);
  model_env.clear_figures();
  model_env.measuring = 1'b1;
  permutation_load(20000);
  model_env.measuring = 1'b0;
  clean = delivered_dws();

  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = 1;
    phys[port].tx_lcrc_per_mille = 1;
  end
  permutation_load(3000);
  model_env.clear_figures();
  model_env.measuring = 1'b1;
  permutation_load(20000);
  model_env.measuring = 1'b0;
  errored = delivered_dws();
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = 0;
    phys[port].tx_lcrc_per_mille = 0;
  end

  ratio = (clean == 0) ? 0.0 : real'(errored) / real'(clean);
  $display("FIGURE: throughput under 1/1000 LCRC errors %.2f%% of the error-free run (%0d of %0d DWs, target 90%%)",
           ratio * 100.0, errored, clean);
  if (ratio < 0.90) begin
    tb_error($sformatf("delivered %.2f%% of the error-free run under LCRC errors, target 90%%",
                       ratio * 100.0));
  end
  check_port_counters(60000);
  model_close(60000);
endtask

// ============================================================================
// Small write flood
// ============================================================================
// One-DW writes at line rate on every port
task automatic test_small_write_flood();
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx   = 1'b0;
  model_env.keep_egress = 1'b0;
  for (int step = 0; step < 6000; step++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partners[port].tx_q.size() < 8) begin
        partners[port].send(make_write(port, (port + 3) % NUM_PORTS, 1));
      end
    end
    @(posedge clk);
  end
  model_close(60000);
endtask

// ============================================================================
// Random mix
// ============================================================================
task automatic test_random_mix();
  for (int port = 0; port < NUM_PORTS; port++) begin
    if ($urandom_range(2) == 0) begin
      partners[port].set_credits(0, CLASS_P, 2 + $urandom_range(14), 32 + $urandom_range(64));
      partners[port].set_credits(0, CLASS_NP, 1 + $urandom_range(6), 8);
      partners[port].release_delay = 20 + $urandom_range(200);
    end
  end
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = $urandom_range(10);
    phys[port].tx_lcrc_per_mille = $urandom_range(10);
  end
  random_traffic(2000, 35, '1, 8);
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = 0;
    phys[port].tx_lcrc_per_mille = 0;
  end
  check_port_counters(200000);
  model_close(200000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int FANIN_LOAD   = 6000;
localparam int FANIN_WARMUP = 1500;

// ============================================================================
// Helpers
// ============================================================================
function automatic int source_of(input bit [15:0] rid);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (source_rid(port) == rid) return port;
  end
  return -1;
endfunction

// ============================================================================
// Fan-in of 512-byte writes
// ============================================================================
// Seven sources keep 512-byte writes queued to one egress. Every write must
// arrive exactly once and in source order.
task automatic fanin_phase(input int target);
  bit [31:0] sent[NUM_PORTS][$];
  int        mark;
  int        lost;
  real       utilisation;

  mark = model_env.egress_log[target].size();
  for (int step = 0; step < FANIN_LOAD; step++) begin
    if (step == FANIN_WARMUP) begin
      model_env.clear_figures();
      model_env.measuring = 1'b1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != target && partners[port].tx_q.size() < 4) begin
        gsw_tlp write;
        write = make_write(port, target, 128);
        sent[port].push_back(write.payload[0]);
        partners[port].send(write);
      end
    end
    @(posedge clk);
  end
  model_env.measuring = 1'b0;
  utilisation = (model_env.offered_beats[target] == 0) ? 0.0 :
                real'(model_env.tlp_beats[target]) / real'(model_env.offered_beats[target]);
  $display("FIGURE: fan-in of 512-byte writes to port %0d, %.2f%% of offered beats carry TLP bytes (%0d of %0d, %0d TLPs)",
           target, utilisation * 100.0, model_env.tlp_beats[target],
           model_env.offered_beats[target], model_env.tlps_sent[target]);
  settle(80000);

  // Delivered once each, in source order
  for (int index = mark; index < model_env.egress_log[target].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp seen;
    int                        source;
    seen   = model_env.egress_log[target][index];
    source = source_of(seen.requester_id());
    if (!seen.is_posted() || seen.is_msg() || source < 0 || source == target) continue;
    if (sent[source].size() == 0) begin
      tb_error($sformatf("port %0d: write %08h from port %0d beyond those sent", target,
                         first_payload(seen), source));
    end else if (sent[source][0] != first_payload(seen)) begin
      tb_error($sformatf("port %0d: write %08h from port %0d out of order or repeated, %08h expected",
                         target, first_payload(seen), source, sent[source][0]));
      return;
    end else begin
      void'(sent[source].pop_front());
    end
  end
  lost = 0;
  for (int port = 0; port < NUM_PORTS; port++) lost += sent[port].size();
  if (lost != 0) tb_error($sformatf("port %0d: %0d writes never arrived", target, lost));
endtask

task automatic test_fanin_512();
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx = 1'b0;
  fanin_phase(3);
  fanin_phase(0);
  model_close(60000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_traffic_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "throughput":        `GSW_TEST(test_throughput())
    "latency":           `GSW_TEST(latency_sizes(1'b0))
    "latency_digest":    `GSW_TEST(latency_sizes(1'b1))
    "lcrc_throughput":   `GSW_TEST(test_lcrc_throughput())
    "small_write_flood": `GSW_TEST(test_small_write_flood())
    "random_mix":        `GSW_TEST(test_random_mix())
    "random_mix_2":      `GSW_TEST(test_random_mix())
    "throughput_64b":    `GSW_TEST(test_throughput_64b())
    "fanin_512":         `GSW_TEST(test_fanin_512())
    default:             found = 1'b0;
  endcase
endtask

// ============================================================================
// gsw_tests_review.svh : broadcast order, fan-in and link-up edge tests
// ============================================================================

localparam int REVIEW_FANIN_LOAD   = 6000;
localparam int REVIEW_FANIN_WARMUP = 1500;
localparam int REVIEW_LINK_TARGET  = 4;
localparam int REVIEW_READ_LIMIT   = 250;

// ============================================================================
// Helpers
// ============================================================================
// Configuration reads of the Vendor ID of each bridge, sent without waiting
task automatic review_cfg_reads(input int count);
  for (int index = 0; index < count; index++) begin
    int bridge;
    bridge = index % NUM_PORTS;
    if (bridge == 0) begin
      partners[0].send(tlp_cfg(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, 0, HOST_RID, host_tag++));
    end else begin
      partners[0].send(tlp_cfg(1'b0, 1'b1, INTERNAL_BUS, 5'(bridge - 1), 3'd0, 0, HOST_RID,
                               host_tag++));
    end
  end
endtask

function automatic gsw_tlp host_completion(input int target, input bit [7:0] tag);
  gsw_tlp tlp;
  tlp = tlp_completion(HOST_RID, STATUS_SC, source_rid(target), tag, 7'h0, 12'd4,
                       pattern(1, payload_seed));
  payload_seed += 32'h0001_0003;
  return tlp;
endfunction

function automatic int source_of(input bit [15:0] rid);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (source_rid(port) == rid) return port;
  end
  return -1;
endfunction

function automatic bit [31:0] first_payload(input gsw_model_pkg::gsw_ref_tlp tlp);
  return (tlp.dws.size() > tlp.hdr_dws()) ? tlp.dws[tlp.hdr_dws()] : 32'h0;
endfunction

// ============================================================================
// Broadcast then read
// ============================================================================
// Each round queues configuration reads and three vendor broadcasts at port 0,
// then a read and a completion to every downstream port. The internal function
// is kept busy by the requests ahead, so the copies of the last broadcast are
// made while the reads and completions that follow it already wait at the
// queue manager. At every downstream partner the copy must come first.
task automatic test_bcast_then_read();
  localparam int ROUNDS     = 8;
  localparam int BROADCASTS = 3;
  bit [31:0] last_word[ROUNDS];
  bit [7:0]  read_tag[ROUNDS][NUM_PORTS];
  bit [7:0]  cpl_tag[ROUNDS][NUM_PORTS];
  bit [31:0] bcast_before;
  int        mark[NUM_PORTS];
  int        passed;

  irq_bring_up();
  axi_read(AXI_INT_MSG_BCAST, bcast_before);
  for (int port = 0; port < NUM_PORTS; port++) mark[port] = model_env.egress_log[port].size();

  // Stimulus
  for (int round = 0; round < ROUNDS; round++) begin
    review_cfg_reads(6 + $urandom_range(6));
    for (int count = 0; count < BROADCASTS; count++) begin
      last_word[round] = 32'h1BD0_0000 + 32'(round * BROADCASTS + count);
      vendor_broadcast(last_word[round]);
    end
    for (int step = 0; step < NUM_DS_PORTS; step++) begin
      gsw_tlp read;
      int     port;
      port                  = 1 + (round + step) % NUM_DS_PORTS;
      read                  = make_read(0, port, 1 + $urandom_range(15));
      read_tag[round][port] = read.tag();
      cpl_tag[round][port]  = 8'(round * NUM_PORTS + port);
      if (round % 2 == 0) begin
        partners[0].send(read);
        partners[0].send(host_completion(port, cpl_tag[round][port]));
      end else begin
        partners[0].send(host_completion(port, cpl_tag[round][port]));
        partners[0].send(read);
      end
    end
    wait_cycles(300 + $urandom_range(700));
  end
  irq_settle(3000);

  // Copy ahead of the read and the completion at every port
  passed = 0;
  for (int port = 1; port < NUM_PORTS; port++) begin
    for (int round = 0; round < ROUNDS; round++) begin
      int copy_at;
      int read_at;
      int cpl_at;
      copy_at = -1;
      read_at = -1;
      cpl_at  = -1;
      for (int index = mark[port]; index < model_env.egress_log[port].size(); index++) begin
        gsw_model_pkg::gsw_ref_tlp seen;
        seen = model_env.egress_log[port][index];
        if (seen.is_msg() && seen.dws.size() > 3 && seen.dws[3] == last_word[round]) begin
          copy_at = index;
        end else if (seen.is_mem() && !seen.has_data() && seen.requester_id() == HOST_RID &&
                     seen.tag() == read_tag[round][port]) begin
          read_at = index;
        end else if (seen.is_cpl() && seen.completer_id() == HOST_RID &&
                     seen.tag() == cpl_tag[round][port]) begin
          cpl_at = index;
        end
      end
      if (copy_at < 0 || read_at < 0 || cpl_at < 0) begin
        tb_error($sformatf("port %0d round %0d: copy at %0d, read at %0d, completion at %0d",
                           port, round, copy_at, read_at, cpl_at));
      end else if (read_at < copy_at || cpl_at < copy_at) begin
        passed++;
        tb_error($sformatf("port %0d round %0d: broadcast copy %08h at %0d, read at %0d, completion at %0d",
                           port, round, last_word[round], copy_at, read_at, cpl_at));
      end
    end
  end
  $display("NOTE  broadcast then read: %0d of %0d ports and rounds saw a read or completion pass the copy",
           passed, ROUNDS * NUM_DS_PORTS);

  check_counter(AXI_INT_MSG_BCAST, bcast_before, ROUNDS * BROADCASTS, "INT_MSG_BCAST");
  model_close(100000);
endtask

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
  for (int step = 0; step < REVIEW_FANIN_LOAD; step++) begin
    if (step == REVIEW_FANIN_WARMUP) begin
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
// Traffic across a link-up
// ============================================================================
// Port 0 streams writes, reads and completions to one downstream port while
// its link falls and returns. A TLP routed near the cycle the port enters
// DL_Active may be sent or flushed, and the model judges each against the
// switch's own DL_Active cycle. Those sent keep their order, every flushed one
// is counted, and every read is answered once.
task automatic linkup_round(input int target, output int order_errors);
  int        index_of[string];
  bit [7:0]  read_tags[$];
  bit [7:0]  cpl_tag;
  int        sent;
  int        mark_target;
  int        mark_host;
  int        phase;
  int        waited;
  int        after_up;
  int        down_at;
  int        max_posted;
  int        max_other;
  int        answered;
  int        urs;
  int        sent_at[3];
  int        up_at;
  int        active_at;
  longint    round_start;

  round_start  = model_env.cycle;
  mark_target  = model_env.egress_log[target].size();
  mark_host    = model_env.egress_log[0].size();
  down_at      = 100 + $urandom_range(300);
  sent         = 0;
  cpl_tag      = 8'h00;
  phase        = 0;
  waited       = 0;
  after_up     = 0;
  order_errors = 0;
  sent_at      = '{0, 0, 0};
  up_at        = -1;
  active_at    = -1;

  // Stream until the port has been active again for a while
  while (phase < 4 && waited < 20000) begin
    // Writes carry tag 0, so that every read of the round has a tag of its own.
    // Writes take the place of reads and completions past their limits, so the
    // stream runs on until the port has been active for a while and every tag
    // stays unique.
    if (partners[0].tx_q.size() < 2) begin
      int     pick;
      gsw_tlp tlp;
      pick = $urandom_range(99);
      if (pick < 50 || (pick < 85 && read_tags.size() >= REVIEW_READ_LIMIT) ||
          (pick >= 85 && cpl_tag == 8'hFF)) begin
        int length;
        length       = 1 + $urandom_range(31);
        tlp          = tlp_mem_write(target_address(target, length), pattern(length, payload_seed),
                                     HOST_RID, 8'h00);
        payload_seed += 32'h0001_0003;
        index_of[$sformatf("W%08h", tlp.payload[0])] = sent;
      end else if (pick < 85) begin
        tlp = make_read(0, target, 1 + $urandom_range(15));
        index_of[$sformatf("R%02h", tlp.tag())] = sent;
        read_tags.push_back(tlp.tag());
      end else begin
        tlp = host_completion(target, cpl_tag);
        index_of[$sformatf("C%02h", cpl_tag)] = sent;
        cpl_tag++;
      end
      partners[0].send(tlp);
      sent++;
      sent_at[phase < 2 ? 0 : phase - 1]++;
    end
    if (phase == 0 && waited == down_at) begin
      phys[target].up_delay = 2 + $urandom_range(40);
      phys[target].link_down(10 + $urandom_range(150));
      phase = 1;
    end else if (phase == 1 && !partners[target].active()) begin
      phase = 2;
    end else if (phase == 2 && partners[target].link_up && up_at < 0) begin
      up_at = waited;
    end else if (phase == 2 && partners[target].active()) begin
      phase     = 3;
      active_at = waited;
    end else if (phase == 3 && ++after_up > 300) begin
      phase = 4;
    end
    waited++;
    @(posedge clk);
  end
  if (phase != 4) tb_error($sformatf("port %0d: link not active again after %0d cycles", target,
                                     waited));
  settle(40000);

  // Order among the TLPs that were sent
  max_posted = -1;
  max_other  = -1;
  for (int index = mark_target; index < model_env.egress_log[target].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp seen;
    string                     key;
    int                        at;
    seen = model_env.egress_log[target][index];
    if (seen.is_cpl() && seen.completer_id() == HOST_RID) begin
      key = $sformatf("C%02h", seen.tag());
    end else if (seen.requester_id() != HOST_RID) begin
      continue;
    end else if (seen.is_posted()) begin
      key = $sformatf("W%08h", first_payload(seen));
    end else begin
      key = $sformatf("R%02h", seen.tag());
    end
    if (!index_of.exists(key)) continue;
    at = index_of[key];
    if (seen.is_posted()) begin
      if (at < max_posted || at < max_other) begin
        order_errors++;
        tb_error($sformatf("port %0d: write %0d of the round sent after a later TLP (%0d, %0d)",
                           target, at, max_posted, max_other));
      end
      max_posted = at;
    end else if (at > max_other) begin
      max_other = at;
    end
  end

  // Every read answered at most once, by the partner or with UR
  answered = 0;
  urs      = 0;
  foreach (read_tags[index]) begin
    int count;
    count = 0;
    for (int entry = mark_host; entry < model_env.egress_log[0].size(); entry++) begin
      gsw_model_pkg::gsw_ref_tlp seen;
      seen = model_env.egress_log[0][entry];
      if (seen.is_cpl() && seen.requester_id() == HOST_RID && seen.tag() == read_tags[index]) begin
        count++;
        if (seen.cpl_status() == STATUS_UR) urs++;
      end
    end
    if (count > 1) tb_error($sformatf("read tag %02h answered %0d times", read_tags[index], count));
    if (count != 0) answered++;
  end
  $display("NOTE  port %0d: %0d TLPs streamed (%0d before the link-down, %0d until it was active, %0d after), %0d reads, %0d answered (%0d with UR)",
           target, sent, sent_at[0], sent_at[1], sent_at[2], read_tags.size(), answered, urs);
  $display("NOTE  port %0d: link down at cycle %0d of the round, LinkUp back at %0d, active at %0d, in DL_Active inside the switch at cycle %0d",
           target, down_at, up_at, active_at, model_env.switch_active_cycle[target] - round_start);
endtask

task automatic test_linkup_traffic();
  localparam int ROUNDS = 4;
  logic [31:0] posted_before;
  logic [31:0] cpl_before;
  logic [31:0] ur_before;
  int          posted_drops[2];
  int          posted_cut[2];
  int          cpl_drops[2];
  int          cpl_cut[2];
  int          mark_host;
  int          order_errors;
  int          total_order_errors;
  bit          ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[0].keep_rx = 1'b0;

  axi_read(port_reg(REVIEW_LINK_TARGET, PORT_POSTED_DROP), posted_before);
  axi_read(port_reg(REVIEW_LINK_TARGET, PORT_CPL_DROP), cpl_before);
  axi_read(AXI_INT_UR_CPL, ur_before);
  mark_host       = model_env.egress_log[0].size();
  posted_drops[0] = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[0]   = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_POSTED,
                                              1'b1);
  cpl_drops[0]    = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[0]      = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_CPL,
                                              1'b1);

  total_order_errors = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    linkup_round(REVIEW_LINK_TARGET, order_errors);
    total_order_errors += order_errors;
    wait_links_active('1, 20000, ok);
    if (!ok) return;
  end
  model_close(60000);

  // Flushed TLPs counted at the port, flushed reads completed with UR
  posted_drops[1] = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[1]   = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_POSTED,
                                              1'b1);
  cpl_drops[1]    = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[1]      = model_env.sb.egress_drops(REVIEW_LINK_TARGET, gsw_model_pkg::DROP_PORT_CPL,
                                              1'b1);
  $display("NOTE  traffic across %0d link-ups, %0d writes and %0d completions dropped, %0d UR completions, %0d order errors",
           ROUNDS, posted_drops[1] - posted_drops[0], cpl_drops[1] - cpl_drops[0],
           status_since(0, mark_host, STATUS_UR), total_order_errors);
  check_counter_rise(port_reg(REVIEW_LINK_TARGET, PORT_POSTED_DROP), posted_before,
                     posted_drops[1] - posted_drops[0], posted_cut[1] - posted_cut[0],
                     "POSTED_DROP of the target port");
  check_counter_rise(port_reg(REVIEW_LINK_TARGET, PORT_CPL_DROP), cpl_before,
                     cpl_drops[1] - cpl_drops[0], cpl_cut[1] - cpl_cut[0],
                     "CPL_DROP of the target port");
  check_counter_rise(AXI_INT_UR_CPL, ur_before, status_since(0, mark_host, STATUS_UR), 0,
                     "INT_UR_CPL");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_review_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "bcast_then_read": `GSW_TEST(test_bcast_then_read())
    "fanin_512":       `GSW_TEST(test_fanin_512())
    "linkup_traffic":  `GSW_TEST(test_linkup_traffic())
    default:           found = 1'b0;
  endcase
endtask

// ============================================================================
// gsw_tests_order.svh : top-level tests of ordering and the queues
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Ordering checks on new watched queues
// ============================================================================
// 64-byte writes with a read every eighth TLP, from every port to its
// neighbour. Each source enqueues nearly every cycle, so the ordering checks
// pick their next watched queue in cycles with an enqueue to it.
task automatic test_order_retarget();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int unsigned step = 0; step < 6000; step++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partners[port].tx_q.size() < 4) begin
        if (source_tag[port] % 8 == 7) begin
          partners[port].send(make_read(port, (port + 1) % NUM_PORTS, 16));
        end else begin
          partners[port].send(make_write(port, (port + 1) % NUM_PORTS, 16));
        end
      end
    end
    @(posedge clk);
  end
  model_close(60000);
endtask

// ============================================================================
// IDO completion behind a posted write
// ============================================================================
// An IDO completion from drive 3:0.0 must not pass that drive's earlier posted
// write to the host while the upstream port is short of posted credits
task automatic test_ido_order();
  gsw_tlp cpl;
  int     early;
  partners[0].set_credits(0, CLASS_P, 2, 16);
  partners[0].withhold[0][int'(CLASS_P)] = 1'b1;
  bring_up();
  keep_received(1'b0);

  // Two writes use up the credits, the third waits
  for (int count = 0; count < 3; count++) begin
    partners[3].send(make_write(3, 0, 4));
  end
  wait_cycles(400);

  // Completions and a read behind it
  cpl = tlp_completion(source_rid(3), STATUS_SC, HOST_RID, 8'h21, 7'h0, 12'd16,
                       pattern(4, 32'hC0DE_0000));
  tlp_set_attr(cpl, 1'b0, 1'b0, 1'b1);
  partners[3].send(cpl);
  cpl = tlp_completion(source_rid(3), STATUS_SC, HOST_RID, 8'h22, 7'h0, 12'd4,
                       pattern(1, 32'hC0DE_1000));
  partners[3].send(cpl);
  cpl = make_read(3, 0, 2);
  tlp_set_attr(cpl, 1'b0, 1'b0, 1'b1);
  partners[3].send(cpl);
  cpl = tlp_completion(source_rid(3) | 16'h0001, STATUS_SC, HOST_RID, 8'h23, 7'h0, 12'd4,
                       pattern(1, 32'hC0DE_2000));
  tlp_set_attr(cpl, 1'b0, 1'b0, 1'b1);
  partners[3].send(cpl);
  wait_cycles(2000);

  early = 0;
  for (int index = 0; index < model_env.egress_log[0].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp seen;
    seen = model_env.egress_log[0][index];
    if ((seen.is_cpl() && seen.completer_id() == source_rid(3)) ||
        (!seen.is_posted() && !seen.is_cpl())) begin
      early++;
    end
  end
  $display("FIGURE: IDO order, %0d same-ID TLPs from drive 3 reached the host ahead of its write",
           early);
  if (early != 0) begin
    tb_error($sformatf("%0d TLPs with drive 3's own ID passed its waiting posted write", early));
  end

  partners[0].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[0].release_held(0, CLASS_P);
  model_close();
endtask

// ============================================================================
// Broadcast barrier
// ============================================================================
// Copies of a broadcast never pass the posted writes that port 0 queued before it
task automatic test_bcast_barrier();
  pme_responder_start();
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].set_credits(0, CLASS_P, 4 + $urandom_range(8), 32 + $urandom_range(32));
    partners[port].release_delay = 100 + $urandom_range(300);
  end
  irq_bring_up();
  for (int round = 0; round < 6; round++) begin
    for (int count = 0; count < 12; count++) begin
      partners[0].send(make_write(0, 1 + $urandom_range(NUM_DS_PORTS - 1), random_length()));
    end
    if (round % 2 == 0) begin
      partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0,
                                   32'h1AB0_0000 + 32'(round)));
    end else begin
      turn_off();
    end
    for (int count = 0; count < 6; count++) begin
      partners[0].send(make_write(0, 1 + $urandom_range(NUM_DS_PORTS - 1), random_length()));
    end
    wait_cycles(200 + $urandom_range(800));
  end
  irq_settle(2000);
  model_close(100000);
endtask

// ============================================================================
// Broadcast fence
// ============================================================================
// Short writes from port 0 to every downstream port, in port order
task automatic fence_writes(input int per_port);
  /*verilator no_inline_task*/
  for (int count = 0; count < per_port; count++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      partners[0].send(make_write(0, port, 1 + $urandom_range(15)));
    end
  end
endtask

task automatic vendor_broadcast(input bit [31:0] tag_word);
  partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0, tag_word));
endtask

// Writes to every port right before and right after each broadcast. Partner 3
// withholds posted credits so that its copies wait behind earlier writes and
// fill its queue, and partner 6 does the same until its link falls, which
// discards both of its waiting copies.
task automatic test_bcast_fence();
  localparam int BLOCKED = 3;
  localparam int FALLING = 6;
  bit        ok;
  bit [31:0] bcast_before;
  bit [31:0] drop_before;

  pme_responder_start();
  partners[BLOCKED].set_credits(0, CLASS_P, 4, 64);
  partners[FALLING].set_credits(0, CLASS_P, 4, 64);
  irq_bring_up();
  axi_read(AXI_INT_MSG_BCAST, bcast_before);
  axi_read(AXI_INT_BCAST_DROP, drop_before);

  // Every link up, one partner holding its copies back
  partners[BLOCKED].withhold[0][int'(CLASS_P)] = 1'b1;
  for (int round = 0; round < 6; round++) begin
    fence_writes(2);
    if (round == 1) begin
      turn_off();
    end else begin
      vendor_broadcast(32'h1FE0_0000 + 32'(round));
    end
    fence_writes(2);
    wait_cycles(50 + $urandom_range(150));
  end
  wait_cycles(1500);
  partners[BLOCKED].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[BLOCKED].release_held(0, CLASS_P);
  irq_settle(2000);

  // A link that falls while its copies wait
  partners[FALLING].withhold[0][int'(CLASS_P)] = 1'b1;
  fence_writes(5);
  vendor_broadcast(32'h1FE0_0010);
  fence_writes(1);
  turn_off();
  fence_writes(2);
  wait_cycles(800);
  partners[FALLING].withhold[0][int'(CLASS_P)] = 1'b0;
  phys[FALLING].link_down(400);
  irq_settle(1500);
  wait_links_active('1, 20000, ok);
  if (!ok) return;

  // The fence holds again on the returned link
  fence_writes(2);
  vendor_broadcast(32'h1FE0_0020);
  fence_writes(2);
  irq_settle(2000);

  check_counter(AXI_INT_MSG_BCAST, bcast_before, 9, "INT_MSG_BCAST");
  check_counter(AXI_INT_BCAST_DROP, drop_before, 2, "INT_BCAST_DROP");
  model_close(100000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int COPY_QUEUE         = 4;

// ============================================================================
// Broadcast settle table full
// ============================================================================
// Partner 3 withholds posted credits, so the copy of the first broadcast waits
// behind writes to port 3 and holds its settle entry. Broadcasts on TC2 are
// discarded by the internal function. Each later broadcast is first discarded,
// for its own bad LCRC or behind a bad TLP, and then arrives again on the
// partner's replay. Discarded broadcasts hold entries behind the first. The table fills while port 3's copy
// queue fills. No copy of a later broadcast may leave before port 3 has room,
// and once partner 3 returns credits every broadcast is copied once to every
// port, in fence order with the writes around it.
task automatic test_bcast_settle_full();
  localparam int BLOCKED = 3;
  localparam int ROUNDS  = 8;
  localparam bit [31:0] TAG = 32'h5E77_0000;
  bit [31:0] bcast_before;
  bit [31:0] drop_before;
  int        copies[NUM_PORTS][ROUNDS];
  int        queued;

  partners[BLOCKED].set_credits(0, CLASS_P, 4, 64);
  irq_bring_up();
  axi_read(AXI_INT_MSG_BCAST, bcast_before);
  axi_read(AXI_INT_MSG_DROP, drop_before);

  partners[BLOCKED].withhold[0][int'(CLASS_P)] = 1'b1;
  for (int count = 0; count < 6; count++) begin
    partners[0].send(make_write(0, BLOCKED, 4));
  end
  vendor_broadcast(TAG);
  for (int count = 0; count < ROUNDS - 1; count++) begin
    partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0,
                                 TAG + 32'h100 + 32'(count), , 2));
  end
  wait_cycles(400);
  // The bad TLP is the broadcast itself, or a long write right before it, so
  // that the broadcast is squashed behind it
  for (int round = 1; round < ROUNDS; round++) begin
    phys[0].rx_bad_lcrc = 1;
    if (round % 2 == 0) partners[0].send(make_write(0, 1, 128));
    vendor_broadcast(TAG + 32'(round));
    fence_writes(1);
    wait_cycles(600);
  end
  wait_cycles(1000);

  // Port 3's copy queue holds four copies, so at most four broadcasts have
  // copies out before it has room
  copies = '{default: 0};
  for (int port = 1; port < NUM_PORTS; port++) begin
    foreach (model_env.egress_log[port][index]) begin
      gsw_model_pkg::gsw_ref_tlp seen;
      seen = model_env.egress_log[port][index];
      if (seen.is_msg() && seen.dws.size() > 3 && seen.dws[3] - TAG < ROUNDS) begin
        copies[port][seen.dws[3] - TAG]++;
      end
    end
  end
  queued = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    if (copies[1][round] != 0) queued++;
  end
  if (queued > COPY_QUEUE || copies[BLOCKED][0] != 0) begin
    tb_error($sformatf("%0d broadcasts copied to port 1 and %0d first copies to port %0d while port %0d had no credits",
                       queued, copies[BLOCKED][0], BLOCKED, BLOCKED));
  end

  partners[BLOCKED].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[BLOCKED].release_held(0, CLASS_P);
  irq_settle(2000);
  check_counter(AXI_INT_MSG_BCAST, bcast_before, ROUNDS, "INT_MSG_BCAST");
  check_counter(AXI_INT_MSG_DROP, drop_before, ROUNDS - 1, "INT_MSG_DROP");
  check_port_counters(100000);
  model_close(100000);
endtask

// ============================================================================
// Settings
// ============================================================================
// Reads or completions from port 3 to port 5 wait for the credits of port 5's
// partner while one-DW writes from port 3 to port 5 pass them.
localparam int        ORDER_SOURCE      = 3;
localparam int        ORDER_TARGET      = 5;
localparam int        ORDER_LEAD_WRITES = 16;
localparam int        ORDER_PASSING     = 10000;
localparam int        ORDER_COUNT_RANGE = 4096;
localparam bit [7:0]  ORDER_TAG         = 8'hE0;
localparam bit [7:0]  PROBE_TAG         = 8'h40;

// Partner advertisement by default
localparam int        PARTNER_PH        = 64;
localparam int        PARTNER_NPH       = 32;

// ============================================================================
// Helpers
// ============================================================================
// A one-DW write, a one-DW read or a completion with one DW, known by its tag
function automatic gsw_tlp order_request(input tlp_class_e cls, input int source,
                                         input int target, input bit [7:0] tag);
  case (cls)
    CLASS_P:  return make_write(source, target, 1);
    CLASS_NP: return tlp_mem_read(target_address(target, 1), 1, source_rid(source), tag);
    default:              return tlp_completion(source_rid(source), STATUS_SC, source_rid(target), tag, 7'h0,
                                    12'd4, pattern(1, {24'h0C_DE00, tag}));
  endcase
endfunction

task automatic order_writes(input int count);
  for (int index = 0; index < count; index++) begin
    partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
  end
endtask

// TLPs of one class and source seen at a port, of one tag or of any
function automatic int order_seen(input int port, input tlp_class_e cls, input int source,
                                  input int tag = -1);
  int count;
  count = 0;
  for (int index = 0; index < model_env.egress_log[port].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp seen;
    seen = model_env.egress_log[port][index];
    if (seen.klass() == cls && seen.order_id() == source_rid(source) &&
        (tag < 0 || seen.tag() == 8'(tag))) begin
      count++;
    end
  end
  return count;
endfunction

// Writes enqueued after request index, which a barrier recorded at its enqueue lags
function automatic int order_writes_after(input int gaps[$], input int index);
  int count;
  count = 0;
  for (int later = index; later < gaps.size(); later++) count += gaps[later];
  return count;
endfunction

// While the target's partner holds back its releases, the switch must send
// exactly the partner's header credits of one class. A credit leaked or
// returned twice by the credit gate shows as one TLP too few or too many.
task automatic probe_window(input int source, input int target, input tlp_class_e cls,
                            input int window);
  /*verilator no_inline_task*/
  int sent_before;
  int sent;
  settle(20000);
  wait_cycles(200);
  partners[target].withhold[0][int'(cls)] = 1'b1;
  sent_before = order_seen(target, cls, source);
  for (int index = 0; index <= window; index++) begin
    partners[source].send(order_request(cls, source, target, PROBE_TAG + 8'(index)));
  end
  wait_cycles(2000 + 20 * window);
  sent = order_seen(target, cls, source) - sent_before;
  $display("FIGURE: %0d of %0d class %0d TLPs sent to port %0d on %0d header credits", sent,
           window + 1, int'(cls), target, window);
  if (sent != window) begin
    tb_error($sformatf("port %0d sent %0d class %0d TLPs on a window of %0d header credits",
                       target, sent, int'(cls), window));
  end
  partners[target].withhold[0][int'(cls)] = 1'b0;
  partners[target].release_held(0, cls);
  model_close(20000);
endtask

// ============================================================================
// Held requests passed by writes
// ============================================================================
// Each request left once and each read had its completion back, no write was
// lost, the port counters agree and every credit is back
task automatic order_check_end(input tlp_class_e cls, input int requests, input int writes,
                               input longint cleared_cycle);
  int          replies;
  int          total;
  logic [31:0] stall;
  logic [15:0] stall_register;

  for (int index = 0; index < requests; index++) begin
    int sent;
    sent = order_seen(ORDER_TARGET, cls, ORDER_SOURCE, ORDER_TAG + index);
    if (sent != 1) begin
      tb_error($sformatf("request %0d (tag %02h) left port %0d %0d times", index,
                         ORDER_TAG + index, ORDER_TARGET, sent));
    end
    if (cls == CLASS_NP) begin
      sent = order_seen(ORDER_SOURCE, CLASS_CPL, ORDER_TARGET, ORDER_TAG + index);
      if (sent != 1) begin
        tb_error($sformatf("read %0d (tag %02h) had %0d completions back at port %0d", index,
                           ORDER_TAG + index, sent, ORDER_SOURCE));
      end
    end
  end
  total = order_seen(ORDER_TARGET, CLASS_P, ORDER_SOURCE);
  if (total != writes) begin
    tb_error($sformatf("port %0d received %0d of %0d writes", ORDER_TARGET, total, writes));
  end

  // Port counters since the clear
  replies = (cls == CLASS_NP) ? requests : 0;
  total   = writes + requests;
  expect_register(port_register(ORDER_SOURCE, PORT_TLP_RX), 32'(total), "TLP_RX of the source");
  expect_register(port_register(ORDER_TARGET, PORT_TLP_TX), 32'(total), "TLP_TX of the target");
  expect_register(port_register(ORDER_TARGET, PORT_TLP_RX), 32'(replies),
                  "TLP_RX of the target");
  expect_register(port_register(ORDER_SOURCE, PORT_TLP_TX), 32'(replies),
                  "TLP_TX of the source");
  expect_register(port_register(ORDER_TARGET, PORT_POSTED_DROP), 32'h0, "POSTED_DROP");
  expect_register(port_register(ORDER_TARGET, PORT_CPL_DROP), 32'h0, "CPL_DROP");
  expect_register(port_register(ORDER_SOURCE, PORT_REPLAY), 32'h0, "REPLAY of the source");
  expect_register(port_register(ORDER_TARGET, PORT_REPLAY), 32'h0, "REPLAY of the target");

  // Header stall of the held class, counted only while it waited
  stall_register = PORT_STALL_FIRST + 16'(8 * int'(cls));
  axi_read(port_register(ORDER_TARGET, stall_register), stall);
  $display("FIGURE: %0d cycles stalled on %s header credits at port %0d", stall,
           cls == CLASS_NP ? "non-posted" : "completion", ORDER_TARGET);
  if (stall == 0 || longint'(stall) > longint'(cycle) - cleared_cycle) begin
    tb_error($sformatf("header stall counter %0d after %0d cycles with the requests held", stall,
                       longint'(cycle) - cleared_cycle));
  end

  check_credits_restored();
  probe_window(ORDER_SOURCE, ORDER_TARGET, cls, 1);
endtask

// Request i is followed by gaps[i] writes. Request 0 takes the partner's only
// header credit of its class, so the next one waits as the queue's candidate
// with the rest behind it. The credits return once every write has arrived,
// or once a given number of them has while the rest are still queued.
task automatic order_pass_run(input tlp_class_e cls, input int gaps[$],
                              input int release_at = -1);
  int     writes;
  int     sent;
  longint cleared_cycle;

  partners[ORDER_TARGET].set_credits(0, cls, 1, 8);
  partners[ORDER_TARGET].withhold[0][int'(cls)] = 1'b1;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  settle(20000);
  axi_write(AXI_COUNTER_CLEAR, 32'h0000_0001);
  cleared_cycle = longint'(cycle);

  writes = 0;
  foreach (gaps[index]) begin
    partners[ORDER_SOURCE].send(order_request(cls, ORDER_SOURCE, ORDER_TARGET,
                                              ORDER_TAG + 8'(index)));
    order_writes(gaps[index]);
    writes += gaps[index];
  end
  for (int index = 1; index < gaps.size(); index++) begin
    int after;
    after = order_writes_after(gaps, index);
    $display("NOTE  request %0d: %0d writes enqueued after it, %0d short of a multiple of %0d",
             index, after, (ORDER_COUNT_RANGE - after % ORDER_COUNT_RANGE) % ORDER_COUNT_RANGE,
             ORDER_COUNT_RANGE);
  end

  // Writes pass the held requests
  if (release_at < 0) begin
    release_at = writes;
    wait_delivered(ORDER_TARGET, 1 + writes, 8 * writes + 20000);
    wait_cycles(500);
  end else begin
    wait_delivered(ORDER_TARGET, 1 + release_at, 8 * release_at + 20000);
  end
  sent = order_seen(ORDER_TARGET, CLASS_P, ORDER_SOURCE);
  $display("FIGURE: %0d of %0d writes passed %0d held requests", sent, writes, gaps.size() - 1);
  if (sent < release_at) begin
    tb_error($sformatf("%0d of %0d writes reached port %0d past the held requests", sent, writes,
                       ORDER_TARGET));
  end
  sent = order_seen(ORDER_TARGET, cls, ORDER_SOURCE);
  if (sent != 1) begin
    tb_error($sformatf("%0d requests reached port %0d on one header credit", sent,
                       ORDER_TARGET));
  end

  // Credits return, and every held request must leave
  partners[ORDER_TARGET].withhold[0][int'(cls)] = 1'b0;
  partners[ORDER_TARGET].release_held(0, cls);
  model_close(40000);
  order_check_end(cls, gaps.size(), writes, cleared_cycle);
endtask

// One read held while 10,000 writes pass
task automatic test_order_wrap_read();
  order_pass_run(CLASS_NP, {ORDER_LEAD_WRITES, ORDER_PASSING});
endtask

// The held read with two more queued behind it
task automatic test_order_wrap_reads();
  order_pass_run(CLASS_NP, {ORDER_LEAD_WRITES, 0, 0, ORDER_PASSING});
endtask

// Completions held by completion credits, two queued behind the first
task automatic test_order_wrap_cpl();
  order_pass_run(CLASS_CPL, {ORDER_LEAD_WRITES, 0, 0, ORDER_PASSING});
endtask

// Reads behind the held one see 4,095, 3,968 and 3,840 writes pass, so their
// recorded barriers trail the retired count by 1, 128 and 256 modulo 4,096
task automatic test_order_wrap_stale();
  order_pass_run(CLASS_NP, {ORDER_LEAD_WRITES, 0, 127, 128, 3840});
endtask

// The credits return with 3,996 writes retired past the reads behind the held
// one and about 400 more still queued, so their barriers trail the retired
// count by 100 modulo 4,096 with more writes outstanding than that. They may
// be delayed until those have retired but must then leave.
task automatic test_order_wrap_queued();
  order_pass_run(CLASS_NP, {ORDER_LEAD_WRITES, 0, 0, 4396}, ORDER_LEAD_WRITES + 3996);
endtask

// ============================================================================
// Reads right behind writes
// ============================================================================
// Port 5's partner returns posted credits slowly, so each write from port 3
// waits while the read right behind it on the link is enqueued and judged.
task automatic test_order_pairs();
  partners[ORDER_TARGET].set_credits(0, CLASS_P, 2, 16);
  partners[ORDER_TARGET].release_delay = 60;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int pair = 0; pair < 200; pair++) begin
    while (partners[ORDER_SOURCE].tx_q.size() > 8) @(posedge clk);
    partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1 + $urandom_range(15)));
    partners[ORDER_SOURCE].send(make_read(ORDER_SOURCE, ORDER_TARGET, 1));
    if (pair % 16 == 15) wait_cycles($urandom_range(400));
  end
  model_close(60000);
  check_credits_restored();
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_P, 2);
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_NP, PARTNER_NPH);
endtask

// ============================================================================
// Enqueues against issues of one queue
// ============================================================================
// The first TLPs of a shape go to an empty queue, and one more follows after
// a delay swept a cycle at a time, so that it is enqueued in every cycle
// around the issue of the last one: with one unissued entry, with the
// candidate issuing and its successor last, behind a long write in flight,
// and on a non-posted queue.
task automatic enqueue_shape(input int shape);
  case (shape)
    0: partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
    1: begin
      partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
      partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
    end
    2: partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 64));
    default:              partners[ORDER_SOURCE].send(make_read(ORDER_SOURCE, ORDER_TARGET, 1));
  endcase
endtask

task automatic test_qm_enqueue_sweep();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int shape = 0; shape < 4; shape++) begin
    for (int delay = 0; delay < 24; delay++) begin
      enqueue_shape(shape);
      wait_cycles(delay);
      if (shape == 3) partners[ORDER_SOURCE].send(make_read(ORDER_SOURCE, ORDER_TARGET, 1));
      else partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
      settle(4000);
    end
  end
  model_close(20000);
  check_credits_restored();
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_P, PARTNER_PH);
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_NP, PARTNER_NPH);
endtask

// ============================================================================
// Underrun and rewind
// ============================================================================
// Port 3 sends one TLP beat in four, so its long writes to port 5 are cut
// through ahead of their data and underrun. A one-DW write follows each of
// them into the same queue while it is in flight, and ports 1 and 2 keep
// other queues of port 5 issuing, so a rewind meets TLPs in every stage.
task automatic test_qm_underrun_rewind();
  longint unsigned nullified;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  nullified = partners[ORDER_TARGET].rx_nullified;

  partners[ORDER_SOURCE].tlp_beat_gap = 3;
  for (int length = 8; length <= 128; length += 8) begin
    partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, length));
    partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1));
  end
  while (!partners[ORDER_SOURCE].idle()) begin
    for (int port = 1; port <= 2; port++) begin
      if (partners[port].tx_q.size() < 4) begin
        partners[port].send(make_write(port, ORDER_TARGET, 1 + $urandom_range(3)));
      end
    end
    @(posedge clk);
  end
  partners[ORDER_SOURCE].tlp_beat_gap = 0;
  model_close(60000);

  nullified = partners[ORDER_TARGET].rx_nullified - nullified;
  $display("FIGURE: port 5 received %0d nullified copies", nullified);
  if (nullified == 0) tb_error("no TLP to port 5 was nullified, so no rewind was exercised");
  check_credits_restored();
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_P, PARTNER_PH);
endtask

// ============================================================================
// Flush against the issue pipeline
// ============================================================================
// The source has sent everything and nothing is owed. The partner of a
// contained port is left out, because completions it made before the trigger
// wait in it for the relink.
task automatic wait_owed(input int unsigned timeout, input string step);
  int unsigned waited;
  waited = 0;
  while (waited < timeout &&
         !(model_env.sb.total_outstanding() == 0 && partners[ORDER_SOURCE].idle())) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(300);
  if (model_env.sb.total_outstanding() == 0 && partners[ORDER_SOURCE].idle()) return;
  tb_error($sformatf("%0d TLPs owed %s", model_env.sb.total_outstanding(), step));
  tb_note(partners[ORDER_SOURCE].status());
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index < model_env.sb.pending[port].size() && index < 4; index++) begin
      if (!model_env.sb.pending[port][index].optional) begin
        tb_note($sformatf("port %0d owes %s (serial %0d)", port,
                          model_env.sb.pending[port][index].sprint(),
                          model_env.sb.pending[port][index].serial));
      end
    end
  end
endtask

// Port 5 is flushed 0 to 15 cycles after the first TLP of a stream of writes
// and reads from port 3 reaches it, so the flush meets TLPs in every stage of
// the issue pipeline. Its link falls, or a malformed write from its partner
// triggers containment, which is released once the flush is done. Writes left
// behind are dropped and counted, and reads are completed with UR.
task automatic flush_sweep(input bit contain);
  logic [31:0] posted_before;
  logic [31:0] ur_before;
  int          drops_before;
  int          cut_before;
  int          drops;
  int          cut;
  int          mark;
  bit          ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  if (contain) set_dpc(ORDER_TARGET, 2'b01, 1'b0);
  axi_read(port_reg(ORDER_TARGET, PORT_POSTED_DROP), posted_before);
  axi_read(AXI_INT_UR_CPL, ur_before);
  mark         = model_env.egress_log[ORDER_SOURCE].size();
  drops_before = model_env.sb.egress_drops(ORDER_TARGET, gsw_model_pkg::DROP_PORT_POSTED);
  cut_before   = model_env.sb.egress_drops(ORDER_TARGET, gsw_model_pkg::DROP_PORT_POSTED, 1'b1);

  for (int offset = 0; offset < 16; offset++) begin
    int first;
    first = model_env.sb.delivered[ORDER_TARGET];
    for (int index = 0; index < 12; index++) begin
      partners[ORDER_SOURCE].send(make_write(ORDER_SOURCE, ORDER_TARGET, 1 + index % 4));
      partners[ORDER_SOURCE].send(make_read(ORDER_SOURCE, ORDER_TARGET, 1));
    end
    wait_delivered(ORDER_TARGET, first + 1, 4000);
    wait_cycles(offset);
    tb_note($sformatf("port %0d flushed %0d cycles into the stream", ORDER_TARGET, offset));
    if (contain) begin
      send_next(ORDER_TARGET, bad_length_write(ORDER_TARGET, 0));
      wait_owed(20000, "while contained");
      tb_note($sformatf("port %0d released", ORDER_TARGET));
      if (!model_env.model.contained[ORDER_TARGET]) begin
        tb_error($sformatf("port %0d: no containment after the malformed write", ORDER_TARGET));
      end
      check_err_regs(ORDER_TARGET);
      clear_err_status(ORDER_TARGET);
      release_dpc(ORDER_TARGET);
    end else begin
      phys[ORDER_TARGET].link_down(100);
    end
    wait_links_active(8'(1 << ORDER_TARGET), 20000, ok);
    if (!ok) return;
    tb_note($sformatf("port %0d active again", ORDER_TARGET));
    settle(20000);
  end
  model_close(60000);

  drops = model_env.sb.egress_drops(ORDER_TARGET, gsw_model_pkg::DROP_PORT_POSTED) - drops_before;
  cut   = model_env.sb.egress_drops(ORDER_TARGET, gsw_model_pkg::DROP_PORT_POSTED, 1'b1) -
          cut_before;
  check_counter_rise(port_reg(ORDER_TARGET, PORT_POSTED_DROP), posted_before, drops, cut,
                     "POSTED_DROP of port 5");
  check_counter_rise(AXI_INT_UR_CPL, ur_before, status_since(ORDER_SOURCE, mark, STATUS_UR), 0,
                     "INT_UR_CPL");
  check_credits_restored();
  probe_window(ORDER_SOURCE, ORDER_TARGET, CLASS_P, PARTNER_PH);
endtask

task automatic test_qm_flush_sweep();
  flush_sweep(1'b0);
endtask

task automatic test_qm_contain_sweep();
  flush_sweep(1'b1);
endtask

// ============================================================================
// Link store reads on every port
// ============================================================================
// One-DW writes at line rate from every port to every other port in turn
task automatic test_qm_all_ports_fetch();
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx = 1'b0;

  for (int step = 0; step < 3000; step++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partners[port].tx_q.size() < 8) begin
        partners[port].send(make_write(port, (port + 1 + step % (NUM_PORTS - 1)) % NUM_PORTS, 1));
      end
    end
    @(posedge clk);
  end
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Helpers
// ============================================================================
// Configuration reads of the Vendor ID of each bridge, sent without waiting
task automatic vendor_id_reads(input int count);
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
    vendor_id_reads(6 + $urandom_range(6));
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
// Dispatch
// ============================================================================
task automatic gsw_run_order_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ido_order":          `GSW_TEST(test_ido_order())
    "bcast_barrier":      `GSW_TEST(test_bcast_barrier())
    "order_retarget":     `GSW_TEST(test_order_retarget())
    "bcast_fence":        `GSW_TEST(test_bcast_fence())
    "order_wrap_read":    `GSW_TEST(test_order_wrap_read())
    "order_wrap_reads":   `GSW_TEST(test_order_wrap_reads())
    "order_wrap_cpl":     `GSW_TEST(test_order_wrap_cpl())
    "order_wrap_stale":   `GSW_TEST(test_order_wrap_stale())
    "order_wrap_queued":  `GSW_TEST(test_order_wrap_queued())
    "order_pairs":        `GSW_TEST(test_order_pairs())
    "qm_enqueue_sweep":   `GSW_TEST(test_qm_enqueue_sweep())
    "qm_underrun_rewind": `GSW_TEST(test_qm_underrun_rewind())
    "qm_flush_sweep":     `GSW_TEST(test_qm_flush_sweep())
    "qm_contain_sweep":   `GSW_TEST(test_qm_contain_sweep())
    "qm_all_ports_fetch": `GSW_TEST(test_qm_all_ports_fetch())
    "bcast_then_read":    `GSW_TEST(test_bcast_then_read())
    "bcast_settle_full":  `GSW_TEST(test_bcast_settle_full())
    default:              found = 1'b0;
  endcase
endtask

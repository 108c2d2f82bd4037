// ============================================================================
// gsw_tests_credit.svh : top-level tests of credits and flow control
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Flow control
// ============================================================================
// 0x66 non-posted header credits at port 1: request 102 goes, request 103 waits
task automatic test_credit_example();
  int total;
  int seen;
  partners[1].set_worked_example();
  bring_up();
  partners[1].auto_complete = 1'b0;
  keep_received(1'b0);
  total = 110;

  for (int count = 0; count < total; count++) begin
    partners[0].send(make_read(0, 1, 1));
  end
  for (int waited = 0; waited < 20000 && model_env.sb.delivered[1] < 'h66; waited++) begin
    @(posedge clk);
  end
  wait_cycles(3000);
  seen = model_env.sb.delivered[1];
  $display("FIGURE: worked example, %0d requests sent on 0x66 credits before UpdateFC", seen);
  if (seen != 'h66) begin
    tb_error($sformatf("port 1 received %0d non-posted requests on 0x66 credits, expected 102",
                       seen));
  end

  partners[1].withhold[0][int'(CLASS_NP)] = 1'b0;
  partners[1].release_held(0, CLASS_NP);
  settle(20000);
  if (model_env.sb.delivered[1] != total) begin
    tb_error($sformatf("port 1 received %0d requests after the UpdateFC, expected %0d",
                       model_env.sb.delivered[1], total));
  end
  model_close();
endtask

// Small finite credits with slow releases on several partners
task automatic test_credit_backpressure();
  partners[2].set_credits(0, CLASS_P, 2, 32);
  partners[2].release_delay = 300;
  partners[5].set_credits(0, CLASS_NP, 1, 1);
  partners[5].set_credits(0, CLASS_P, 4, 64);
  partners[5].release_delay = 150;
  partners[0].set_credits(0, CLASS_CPL, 4, 32);
  partners[0].set_credits(0, CLASS_P, 8, 40);
  partners[0].release_delay = 80;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  random_traffic(900, 30);
  model_close(200000);
endtask

// ============================================================================
// Flow Control Protocol Error in FC_INIT1
// ============================================================================
// The partner of port 3 holds back its own InitFC1 set after a link-down. Once
// the switch is seen sending InitFC1, two posted InitFC1 with different values
// are sent, and the port is still in FC_INIT1 because NP and Cpl are missing.
task automatic test_fc_init1_mismatch();
  bit          ok;
  logic [31:0] status;
  int          hdr;
  int          data;
  int          timer;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_reporting(3, 4'b0110, 1'b1);

  hdr  = partners[3].adv_hdr[0][int'(CLASS_P)];
  data = partners[3].adv_data[0][int'(CLASS_P)];
  partners[3].initfc_delay = 400;
  phys[3].link_down(100);
  wait_cycles(110);
  timer = 0;
  while (partners[3].got_init[0] == '0 && timer < 20000) begin
    @(posedge clk);
    timer++;
  end
  if (partners[3].got_init[0] == '0) tb_error("port 3 sent no InitFC1 after its link returned");
  if (partners[3].phase[0] != FC_INIT1) tb_error("the partner of port 3 left FC_INIT1 early");

  // The error and its message are owed before the DLLPs go out, because the
  // switch may see both InitFC1 in one beat and report at once
  model_env.log_link_error(3, 1'b1, gsw_model_pkg::UNC_FC_PROTOCOL);
  partners[3].send_dllp(dllp_fc(DLLP_INIT1, CLASS_P, 0, hdr, data));
  partners[3].send_dllp(dllp_fc(DLLP_INIT1, CLASS_P, 0, hdr + 32, data + 256));
  partners[3].initfc_delay = 0;
  wait_links_active('1, 40000, ok);
  if (!ok) return;
  settle_errors();

  axi_read(cfg_window(3, CFG_AER_UNC_STS), status);
  if (!status[gsw_model_pkg::UNC_FC_PROTOCOL]) begin
    tb_error($sformatf("bridge 3: Flow Control Protocol Error not set after a repeated InitFC1 (%08h)",
                       status));
  end
  check_err_regs(3);

  // The first advertisement stays in force. With posted credits held back,
  // a switch that took the larger values would overrun the partner.
  partners[3].withhold[0][int'(CLASS_P)] = 1'b1;
  for (int index = 0; index < hdr + 16; index++) partners[0].send(make_write(0, 3, 1));
  wait_cycles(3000);
  partners[3].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[3].release_held(0, CLASS_P);
  random_traffic(300, 20);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Receiver overflow
// ============================================================================
// Port 3 fills the buffer towards a port that takes nothing, waits until its credit
// limit has stood still, and then sends one write beyond it
task automatic test_rx_overflow();
  gsw_tlp tlp;
  int     limit;
  int     still;

  partners[7].set_credits(0, CLASS_P, 4, 64);
  partners[7].withhold[0][int'(CLASS_P)] = 1'b1;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_reporting(3, 4'b0100, 1'b0);
  for (int round = 0; round < 120; round++) begin
    for (int port = 0; port < 7; port++) partners[port].send(make_write(port, 7, 64));
  end

  // The limit of posted headers stands still for 3000 cycles with the partner stalled
  still = 0;
  limit = partners[3].cl_hdr[0][int'(CLASS_P)];
  repeat (100000) begin
    @(posedge clk);
    if (partners[3].cl_hdr[0][int'(CLASS_P)] != limit || partners[3].credits_ok(0, int'(CLASS_P), 16)) begin
      limit = partners[3].cl_hdr[0][int'(CLASS_P)];
      still = 0;
    end else if (++still >= 3000) begin
      break;
    end
  end
  if (still < 3000) tb_error("the posted credit limit of port 3 never stood still");

  tlp = make_write(3, 7, 64);
  tlp.tx_ignore_credits = 1'b1;
  model_env.overflow_headers[3] = '{tlp.hdr[0], tlp.hdr[1]};
  send_next(3, tlp);
  wait_cycles(2000);
  check_err_regs(3);

  // Port 7 takes its writes and the rest drains
  for (int port = 0; port < 7; port++) partners[port].tx_q.delete();
  partners[7].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[7].release_held(0, CLASS_P);
  model_close(200000);
  check_err_regs(3);
endtask

// ============================================================================
// InitFC sets
// ============================================================================
// Each VC of a port must send InitFC1 of all three types before its first
// InitFC2, and InitFC2 of all three types before its first UpdateFC.
bit       initfc_watch;
bit [2:0] initfc1_sent[NUM_PORTS][2];
bit [2:0] initfc2_sent[NUM_PORTS][2];
bit       initfc2_phase[NUM_PORTS][2];
int       initfc_sets[NUM_PORTS];

function automatic void initfc_seen(input int port, input dllp_info_t info);
  int vc;
  vc = info.vc;
  if (vc > 1) return;
  case (info.kind)
    DLLP_INIT1: begin
      if (initfc2_phase[port][vc]) begin
        initfc1_sent[port][vc]  = '0;
        initfc2_sent[port][vc]  = '0;
        initfc2_phase[port][vc] = 1'b0;
      end
      initfc1_sent[port][vc][int'(info.cls)] = 1'b1;
    end
    DLLP_INIT2: begin
      if (!initfc2_phase[port][vc] && initfc1_sent[port][vc] != 3'b111) begin
        tb_error($sformatf("port %0d VC%0d: InitFC2 after InitFC1 types %03b only", port, vc,
                           initfc1_sent[port][vc]));
      end
      initfc2_phase[port][vc] = 1'b1;
      initfc2_sent[port][vc][int'(info.cls)] = 1'b1;
    end
    DLLP_UPDATE: begin
      if (initfc2_phase[port][vc] && initfc2_sent[port][vc] != 3'b111) begin
        tb_error($sformatf("port %0d VC%0d: UpdateFC after InitFC2 types %03b only", port, vc,
                           initfc2_sent[port][vc]));
      end
      if (initfc2_phase[port][vc] && initfc2_sent[port][vc] == 3'b111) initfc_sets[port]++;
      initfc1_sent[port][vc]  = '0;
      initfc2_sent[port][vc]  = '0;
      initfc2_phase[port][vc] = 1'b0;
    end
    default:                  ;
  endcase
endfunction

always @(posedge clk) begin
  if (initfc_watch && rst_n === 1'b1) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (phy_tx[port].valid === 1'b1 && phy_tx_ready[port] === 1'b1) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (phy_tx[port].dllp_valid[slot]) begin
            initfc_seen(port, dllp_parse(phy_tx[port].data[2*slot]));
          end
        end
      end
    end
  end
end

// Bring-up of every port, then three link-downs of each downstream port
task automatic test_fc_init_sets();
  bit ok;
  initfc_watch = 1'b1;
  bring_up(8'b0100_0010);
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int round = 0; round < 3; round++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      phys[port].link_down(100 + 40 * port + 13 * round);
    end
    wait_links_active('1, 40000, ok);

    // Traffic drains before the next link-down, which would otherwise drop it
    random_traffic(100, 30);
    settle(40000);
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (initfc_sets[port] == 0) begin
      tb_error($sformatf("port %0d: no complete FC initialization seen", port));
    end
  end
  model_close(100000);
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
// Credits of discarded TLPs
// ============================================================================
// The room a partner sees, (CL - CC) mod 2^w, must never exceed the switch's
// initial advertisement, because every credit returned was consumed first.
bit discard_watch;
bit discard_over[NUM_PORTS][2][3];

function automatic int offered_hdr(input int port, input int vc, input int cls);
  return (partners[port].cl_hdr[vc][cls] - partners[port].cc_hdr[vc][cls]) & 'hFF;
endfunction

function automatic int offered_data(input int port, input int vc, input int cls);
  return (partners[port].cl_data[vc][cls] - partners[port].cc_data[vc][cls]) & 'hFFF;
endfunction

always @(posedge clk) begin
  if (discard_watch) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < 2; vc++) begin
        if (partners[port].phase[vc] != FC_DONE) continue;
        for (int cls = 0; cls < 3; cls++) begin
          bit over;
          over = (!partners[port].inf_hdr[vc][cls] &&
                  offered_hdr(port, vc, cls) > partners[port].init_hdr[vc][cls]) ||
                 (!partners[port].inf_data[vc][cls] &&
                  offered_data(port, vc, cls) > partners[port].init_data[vc][cls]);
          if (over && !discard_over[port][vc][cls]) begin
            tb_error($sformatf("port %0d VC%0d class %0d: %0d header and %0d data credits offered, beyond the initial %0d and %0d",
                               port, vc, cls, offered_hdr(port, vc, cls), offered_data(port, vc, cls),
                               partners[port].init_hdr[vc][cls], partners[port].init_data[vc][cls]));
          end
          discard_over[port][vc][cls] = over;
        end
      end
    end
  end
end

// Once idle, the switch offers a port exactly its initial advertisement
// again. Each step is compared with the room seen after the step before, so
// that credits lost or gained earlier are not charged to it again.
int discard_hdr_seen[NUM_PORTS][2][3];
int discard_data_seen[NUM_PORTS][2][3];

function automatic void offered_from_init(input int port);
  for (int vc = 0; vc < 2; vc++) begin
    discard_hdr_seen[port][vc]  = partners[port].init_hdr[vc];
    discard_data_seen[port][vc] = partners[port].init_data[vc];
  end
endfunction

function automatic bit offered_as_seen(input int port);
  for (int vc = 0; vc < 2; vc++) begin
    if (partners[port].phase[vc] != FC_DONE) continue;
    for (int cls = 0; cls < 3; cls++) begin
      if ((!partners[port].inf_hdr[vc][cls] &&
           offered_hdr(port, vc, cls) != discard_hdr_seen[port][vc][cls]) ||
          (!partners[port].inf_data[vc][cls] &&
           offered_data(port, vc, cls) != discard_data_seen[port][vc][cls])) begin
        return 1'b0;
      end
    end
  end
  return 1'b1;
endfunction

task automatic check_offered_again(input string step, input int port = 0);
  /*verilator no_inline_task*/
  bit exact;
  settle(40000);
  if (!partners_quiet()) begin
    tb_error($sformatf("after %s: port %0d still holds %0d TLPs unsent", step, port,
                       partners[port].tx_q.size()));
    partners[port].tx_q.delete();
    settle(40000);
  end

  // Returned credits follow within a few UpdateFC periods
  exact = 1'b0;
  for (int waited = 0; waited < 2000 && !exact; waited++) begin
    @(posedge clk);
    exact = offered_as_seen(port);
  end

  for (int vc = 0; vc < 2; vc++) begin
    if (partners[port].phase[vc] != FC_DONE) continue;
    for (int cls = 0; cls < 3; cls++) begin
      $display("NOTE  after %s: port %0d VC%0d class %0d offers %0d/%0d header and %0d/%0d data credits",
               step, port, vc, cls, offered_hdr(port, vc, cls), partners[port].init_hdr[vc][cls],
               offered_data(port, vc, cls), partners[port].init_data[vc][cls]);
      discard_hdr_seen[port][vc][cls]  = offered_hdr(port, vc, cls);
      discard_data_seen[port][vc][cls] = offered_data(port, vc, cls);
    end
  end
  if (!exact) begin
    tb_error($sformatf("after %s: the credits port %0d offers changed, so they are not its initial advertisement",
                       step, port));
  end
endtask

// TLPs of one class into a port leave its partner within the bound. Requests
// go to port 2, and port 2 reads from the port for completions.
task automatic check_class_flows(input tlp_class_e cls, input int tc, input string step,
                                 input int port = 0);
  /*verilator no_inline_task*/
  for (int count = 0; count < 6; count++) begin
    case (cls)
      CLASS_P:   partners[port].send(make_write(port, 2, 128, tc));
      CLASS_NP:  partners[port].send(make_read(port, 2, 16, tc));
      default:   partners[2].send(make_read(2, port, 64, tc));
    endcase
  end
  for (int waited = 0; waited < 20000 && !partners_quiet(); waited++) @(posedge clk);
  if (!partners_quiet()) begin
    tb_error($sformatf("after %s: %s traffic stalled with %0d TLPs unsent at port %0d", step,
                       cls.name(), partners[port].tx_q.size(), port));
  end
  check_offered_again({step, " and traffic"}, port);
endtask

// A prefix DW 90000000 ahead of a 3-DW header and its payload
function automatic gsw_tlp prefixed(input tlp_class_e cls, input int tc);
  dw_q_t header;
  dw_q_t data;
  header.push_back(32'h9000_0000);
  case (cls)
    CLASS_P: begin
      header.push_back({FMT_3DW_DATA, TYPE_MRD, 1'b0, 3'(tc), 20'h0_0002});
      header.push_back({HOST_RID, next_tag(0), 8'hFF});
      data.push_back(port_window(2));
      data.push_back(32'hA5A5_0001);
      data.push_back(32'hA5A5_0002);
    end
    CLASS_NP: begin
      header.push_back({FMT_3DW, TYPE_MRD, 1'b0, 3'(tc), 20'h0_0001});
      header.push_back({HOST_RID, next_tag(0), 8'h0F});
      data.push_back(port_window(2));
    end
    default: begin
      header.push_back({FMT_3DW_DATA, TYPE_CPL, 1'b0, 3'(tc), 20'h0_0001});
      header.push_back({HOST_RID, 16'h0004});
      data.push_back({source_rid(2), 8'h00, 8'h00});
      data.push_back(32'hC0C0_0001);
    end
  endcase
  return tlp_raw(header, data);
endfunction

// Port 0 receives malformed TLPs on VC0 and, with TC7 on VC1, prefixed ones.
// After each, the credits its Length field or the TLP behind the prefix
// consumed must all come back, and traffic of that class must still flow.
task automatic test_discard_credits();
  gsw_tlp tlp;

  discard_watch = 1'b1;
  bring_up(8'b0000_0101);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  offered_from_init(0);
  check_offered_again("bring-up");

  // Length 129 with its 129 DWs, over the maximum payload
  partners[0].send(make_write(0, 2, 129));
  check_offered_again("Length 129 with 129 DWs");
  check_class_flows(CLASS_P, 0, "Length 129 with 129 DWs");

  // Length 0 (1,024 DWs) with 8 DWs, once and then three in a row
  tlp = make_write(0, 2, 8);
  tlp.hdr[0][9:0] = 10'd0;
  partners[0].send(tlp);
  check_offered_again("Length 0 with 8 DWs");
  for (int count = 0; count < 3; count++) begin
    tlp = make_write(0, 2, 8);
    tlp.hdr[0][9:0] = 10'd0;
    partners[0].send(tlp);
  end
  check_class_flows(CLASS_P, 0, "three of Length 0 with 8 DWs");

  // A read with a DW of payload, which its header charges no data credit
  tlp = make_read(0, 2, 4);
  tlp.payload.push_back(32'h0BAD_0BAD);
  partners[0].send(tlp);
  check_class_flows(CLASS_NP, 0, "a read with one DW of payload");

  // Prefixed write, read and completion on VC0, then on VC1
  for (int tc = 0; tc <= 7; tc += 7) begin
    partners[0].send(prefixed(CLASS_P, tc));
    check_class_flows(CLASS_P, tc, $sformatf("a prefixed write on TC%0d", tc));
    partners[0].send(prefixed(CLASS_NP, tc));
    check_class_flows(CLASS_NP, tc, $sformatf("a prefixed read on TC%0d", tc));
    partners[0].send(prefixed(CLASS_CPL, tc));
    check_class_flows(CLASS_CPL, tc, $sformatf("a prefixed completion on TC%0d", tc));
  end

  // Length 9 with 8 DWs on VC1
  tlp = make_write(0, 2, 8, 7);
  tlp.hdr[0][9:0] = 10'd9;
  partners[0].send(tlp);
  check_class_flows(CLASS_P, 7, "Length 9 with 8 DWs on TC7");

  model_close(60000);
  check_err_regs(0);
  discard_watch = 1'b0;
endtask

// ============================================================================
// UpdateFC timer at short limits
// ============================================================================
// The partner of port 3 sends three one-DW reads to the host, fewer
// non-posted header credits than any threshold, so only the UpdateFC timer
// returns them. A read's credit comes back by the time the read leaves, which
// is before the host's partner receives it. The UpdateFC must then follow
// within the limit, plus UPDATEFC_SLACK cycles for the credit return, the
// other types served in turn and the DLLP slots of the PHY.
localparam logic [15:0] AXI_UPDATEFC_LIMIT = 16'h0018;
localparam int          UPDATEFC_PORT      = 3;
localparam int          UPDATEFC_READS     = 3;
localparam int          UPDATEFC_SLACK     = 64;

task automatic updatefc_case(input int limit);
  longint unsigned received_start;
  longint          arrived;
  longint          restored;
  int              room;
  int              full;

  axi_write(AXI_UPDATEFC_LIMIT, 32'(limit));
  settle(20000);
  wait_cycles(400);
  full           = partners[UPDATEFC_PORT].init_hdr[0][int'(CLASS_NP)];
  received_start = partners[0].rx_tlps;
  for (int index = 0; index < UPDATEFC_READS; index++) begin
    partners[UPDATEFC_PORT].send(make_read(UPDATEFC_PORT, 0, 1));
  end

  arrived  = -1;
  restored = -1;
  repeat (4000) begin
    @(posedge clk);
    room = (partners[UPDATEFC_PORT].cl_hdr[0][int'(CLASS_NP)] -
            partners[UPDATEFC_PORT].cc_hdr[0][int'(CLASS_NP)]) & 'hFF;
    if (arrived < 0 && partners[0].rx_tlps - received_start >= UPDATEFC_READS) begin
      arrived = longint'(cycle);
    end
    if (arrived >= 0 && partners[UPDATEFC_PORT].tx_q.size() == 0 && room == full) begin
      restored = longint'(cycle);
      break;
    end
    if (arrived >= 0 && longint'(cycle) - arrived > limit + 2 * UPDATEFC_SLACK) break;
  end

  $display("NOTE  UPDATEFC_LIMIT %0d: non-posted credits restored %0d cycles after the last read arrived",
           limit, (restored < 0) ? -1 : restored - arrived);
  if (arrived < 0) begin
    tb_error($sformatf("UPDATEFC_LIMIT %0d: the host received %0d of %0d reads", limit,
                       partners[0].rx_tlps - received_start, UPDATEFC_READS));
  end else if (restored < 0 || restored - arrived > limit + UPDATEFC_SLACK) begin
    tb_error($sformatf("UPDATEFC_LIMIT %0d: %0d of %0d non-posted header credits at port %0d after %0d cycles, bound %0d",
                       limit, room, full, UPDATEFC_PORT, longint'(cycle) - arrived,
                       limit + UPDATEFC_SLACK));
  end
  settle(20000);
endtask

task automatic test_updatefc_limit_one();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  updatefc_case(2);
  for (int round = 0; round < 6; round++) updatefc_case(1);

  // Traffic on every port under the shortest limit
  random_traffic(1200, 40);
  model_close(60000);
  check_credits_restored();
  axi_write(AXI_UPDATEFC_LIMIT, 32'h0000_00C8);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_credit_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "credit_example":         `GSW_TEST(test_credit_example())
    "credit_backpressure":    `GSW_TEST(test_credit_backpressure())
    "rx_overflow":            `GSW_TEST(test_rx_overflow())
    "fc_init_sets":           `GSW_TEST(test_fc_init_sets())
    "fc_init1_mismatch":      `GSW_TEST(test_fc_init1_mismatch())
    "credit_example_sources": `GSW_TEST(test_credit_example_sources())
    "discard_credits":        `GSW_TEST(test_discard_credits())
    "updatefc_limit_one":     `GSW_TEST(test_updatefc_limit_one())
    default:                  found = 1'b0;
  endcase
endtask

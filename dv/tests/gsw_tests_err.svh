// ============================================================================
// gsw_tests_err.svh : error, containment and access control tests
// ============================================================================

localparam int          CFG_DEV_CTL      = 'h48;
localparam int          CFG_AER_UNC_STS  = 'h144;
localparam int          CFG_AER_UNC_MASK = 'h148;
localparam int          CFG_AER_COR_STS  = 'h150;
localparam int          CFG_AER_COR_MASK = 'h154;
localparam int          CFG_ACS_CTL      = 'h184;
localparam int          CFG_DPC_CTL      = 'h1A4;
localparam int          CFG_DPC_STS      = 'h1A8;
localparam logic [15:0] AXI_INT_CA_CPL   = 16'h0040;
localparam logic [15:0] AXI_INT_FWD_DROP = 16'h004C;
localparam bit   [7:0]  FOREIGN_BUS      = 8'h70;

localparam int ERR_OFFSETS[16] = '{'h140, 'h144, 'h148, 'h14C, 'h150, 'h154, 'h158, 'h15C,
                                   'h160, 'h164, 'h168, 'h180, 'h184, 'h1A0, 'h1A4, 'h1A8};

// ============================================================================
// Helpers
// ============================================================================
// Configuration write through the management window, told to the model once done
task automatic err_cfg_write(input int bridge, input int offset, input logic [31:0] data,
                             input logic [3:0] strobe);
  axi_write(cfg_window(bridge, offset), data, strobe);
  model_env.model.mgmt_write(bridge, offset / 4, strobe, data);
endtask

task automatic check_err_regs(input int bridge);
  foreach (ERR_OFFSETS[index]) begin
    check_cfg_window(bridge, ERR_OFFSETS[index]);
  end
  $display("NOTE  bridge %0d: uncorrectable %08h correctable %08h pointer %0d DPC %08h", bridge,
           model_env.model.bridges[bridge].regs[gsw_model_pkg::CFG_AER_UNC_STS],
           model_env.model.bridges[bridge].regs[gsw_model_pkg::CFG_AER_COR_STS],
           model_env.model.bridges[bridge].regs[gsw_model_pkg::CFG_AER_CTRL],
           (bridge == 0) ? 32'h0 : model_env.model.bridges[bridge].regs[gsw_model_pkg::CFG_DPC_STATUS]);
endtask

task automatic check_all_err_regs();
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    check_err_regs(bridge);
  end
endtask

task automatic clear_err_status(input int bridge);
  err_cfg_write(bridge, CFG_AER_UNC_STS, 32'hFFFF_FFFF, 4'hF);
  err_cfg_write(bridge, CFG_AER_COR_STS, 32'hFFFF_FFFF, 4'hF);
endtask

// Device Control enables (COR, NONFATAL, FATAL, UR) and Command SERR# Enable
task automatic set_reporting(input int bridge, input bit [3:0] enables, input bit serr);
  err_cfg_write(bridge, CFG_DEV_CTL, {24'h0, 4'h1, enables}, 4'b0001);
  err_cfg_write(bridge, CFG_COMMAND, {23'h0, serr, 8'h00}, 4'b0010);
endtask

task automatic set_bridge_serr(input int bridge, input bit enable);
  err_cfg_write(bridge, CFG_BRIDGE_CTRL, {14'h0, enable, 17'h0}, 4'b0100);
endtask

task automatic set_acs(input int bridge, input bit [4:0] enables);
  err_cfg_write(bridge, CFG_ACS_CTL, {11'h0, enables, 16'h0}, 4'b0100);
endtask

// Trigger Enable, Completion Control, Interrupt Enable and ERR_COR Enable
task automatic set_dpc(input int bridge, input bit [1:0] trigger, input bit abort,
                       input bit err_cor = 1'b0);
  err_cfg_write(bridge, CFG_DPC_CTL, {11'h0, err_cor, 1'b0, abort, trigger, 16'h0}, 4'b0100);
endtask

task automatic release_dpc(input int bridge);
  err_cfg_write(bridge, CFG_DPC_STS, 32'h0000_0001, 4'b0001);
endtask

// A TLP ahead of everything else the partner has queued
task automatic send_next(input int port, input gsw_tlp tlp);
  tlp.port = port;
  partners[port].tx_q.push_front(tlp);
endtask

function automatic gsw_tlp bad_length_write(input int source, input int target);
  gsw_tlp tlp;
  tlp = make_write(source, target, 8);
  tlp.hdr[0][9:0] = 10'd9;
  return tlp;
endfunction

function automatic gsw_tlp err_message(input int port, input bit [7:0] code);
  return tlp_message(code, ROUTE_TO_RC, source_rid(port), 8'h00);
endfunction

task automatic settle_errors(input int unsigned timeout = 40000);
  settle(timeout);
  wait_cycles(300);
endtask

task automatic wait_until_tx_busy(input int port, input int unsigned timeout);
  repeat (timeout) begin
    if (model_env.tx_in_tlp[port]) return;
    @(posedge clk);
  end
  tb_error($sformatf("port %0d never started a TLP", port));
endtask

// With every buffer drained, each partner again sees the switch's full VC0 advertisement
task automatic check_credits_restored();
  int full_hdr[3]  = '{64, 32, 64};
  int full_data[3] = '{512, 32, 224};
  wait_cycles(2000);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int cls = 0; cls < 3; cls++) begin
      int hdr_room;
      int data_room;
      hdr_room  = (partners[port].cl_hdr[0][cls] - partners[port].cc_hdr[0][cls]) & 'hFF;
      data_room = (partners[port].cl_data[0][cls] - partners[port].cc_data[0][cls]) & 'hFFF;
      if (!partners[port].inf_hdr[0][cls] && hdr_room != full_hdr[cls]) begin
        tb_error($sformatf("port %0d class %0d: %0d header credits available after draining, expected %0d",
                           port, cls, hdr_room, full_hdr[cls]));
      end
      if (!partners[port].inf_data[0][cls] && data_room != full_data[cls]) begin
        tb_error($sformatf("port %0d class %0d: %0d data credits available after draining, expected %0d",
                           port, cls, data_room, full_data[cls]));
      end
    end
  end
endtask

// Completions with a status seen at every port; partners only ever complete with SC
function automatic int delivered_with_status(input bit [2:0] status);
  int count;
  count = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int index = 0; index < model_env.egress_log[port].size(); index++) begin
      if (model_env.egress_log[port][index].is_cpl() &&
          model_env.egress_log[port][index].cpl_status() == status) begin
        count++;
      end
    end
  end
  return count;
endfunction

task automatic check_err_counter(input logic [15:0] address, input int expected, input string name);
  logic [31:0] value;
  axi_read(address, value);
  if (value != 32'(expected)) tb_error($sformatf("%s %0d, expected %0d", name, value, expected));
endtask

// ============================================================================
// Every AER class once
// ============================================================================
task automatic test_aer_classes();
  gsw_tlp tlp;
  int     timer;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Link level, correctable
  phys[3].rx_framing = 1;
  phys[0].rx_bad_dllp = 1;
  settle_errors();
  phys[1].rx_bad_lcrc = 1;
  partners[1].send(make_write(1, 0, 4));
  settle_errors();

  // Replay timeout and rollover: the partner of port 6 stops acknowledging
  partners[6].mute_acks = 1'b1;
  partners[0].send(make_write(0, 6, 4));
  timer = 0;
  while (phys[6].retrain_requests == 0 && timer < 20000) begin
    @(posedge clk);
    timer++;
  end
  partners[6].mute_acks = 1'b0;
  if (phys[6].retrain_requests == 0) tb_error("port 6 never requested a retrain");
  model_env.log_link_error(6, 1'b0, gsw_model_pkg::COR_REPLAY_TIMEOUT);
  model_env.log_link_error(6, 1'b0, gsw_model_pkg::COR_REPLAY_ROLL);
  settle_errors();

  // Link level, uncorrectable
  partners[7].send_dllp(dllp_acknak(1'b0, 1000));
  model_env.log_link_error(7, 1'b1, gsw_model_pkg::UNC_DL_PROTOCOL);
  partners[1].send_dllp(dllp_fc(DLLP_UPDATE, CLASS_P, 0,
                                (partners[1].ca_hdr[0][0] - 10) & 'hFF,
                                partners[1].ca_data[0][0]));
  model_env.log_link_error(1, 1'b1, gsw_model_pkg::UNC_FC_PROTOCOL);
  settle_errors();
  phys[4].link_down(100);
  wait_cycles(600);

  // TLP errors
  tlp = make_write(2, 0, 8);
  tlp_set_poisoned(tlp);
  partners[2].send(tlp);
  partners[0].send(tlp_completion(source_rid(0), STATUS_SC, 16'h6000, 8'h11, 7'h0, 12'd4,
                                  '{32'h1234_5678}));
  partners[5].send(bad_length_write(5, 0));
  partners[0].send(tlp_mem_write(UNCLAIMED_MEMORY, pattern(4, 32'h77), HOST_RID, next_tag(0)));
  partners[6].send(make_read(6, 6, 4));
  set_acs(3, 5'b00001);
  tlp = make_write(3, 0, 4);
  tlp.hdr[1][31:24] = FOREIGN_BUS;
  partners[3].send(tlp);
  settle_errors();
  model_close();
  check_all_err_regs();

  // Status clears by writing ones; the sticky masks and pointers stay
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) clear_err_status(bridge);
  check_all_err_regs();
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
// A second error while the first is unread
// ============================================================================
task automatic test_aer_back_to_back();
  gsw_tlp tlp;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Two malformed TLPs back to back: the pointer and header stay with the first
  partners[4].send(bad_length_write(4, 0));
  partners[4].send(bad_length_write(4, 1));
  settle_errors();
  check_err_regs(4);

  // Another class while the pointer is held
  tlp = make_write(4, 2, 4);
  tlp_set_poisoned(tlp);
  partners[4].send(tlp);
  partners[4].send(make_read(4, 4, 2));
  settle_errors();
  check_err_regs(4);

  // A correctable error twice
  phys[4].rx_bad_dllp = 2;
  settle_errors();
  check_err_regs(4);

  // Clearing the pointed bit frees the pointer for the next error
  err_cfg_write(4, CFG_AER_UNC_STS, 32'h0004_0000, 4'hF);
  check_err_regs(4);
  partners[4].send(make_write(4, 4, 2));
  settle_errors();
  check_err_regs(4);

  // A masked error sets only its status
  err_cfg_write(2, CFG_AER_UNC_MASK, 32'h0004_0000, 4'hF);
  partners[2].send(bad_length_write(2, 0));
  settle_errors();
  check_err_regs(2);
  model_close();
endtask

// ============================================================================
// Error messages under each enable combination
// ============================================================================
task automatic test_err_messages();
  int bridges_used[2] = '{0, 2};

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int combo = 0; combo < 32; combo++) begin
    foreach (bridges_used[index]) begin
      int bridge;
      bridge = bridges_used[index];
      set_reporting(bridge, combo[3:0], combo[4]);
      err_cfg_write(bridge, CFG_AER_COR_MASK, combo[0] ? 32'h0 : 32'h0000_2000, 4'hF);
    end

    // Correctable, posted and non-posted UR, fatal, at bridge 0 and bridge 2
    phys[0].rx_bad_dllp = 1;
    phys[2].rx_bad_dllp = 1;
    wait_cycles(300);
    partners[0].send(tlp_mem_write(UNCLAIMED_MEMORY, pattern(2, 32'h55), HOST_RID,
                                   next_tag(0)));
    partners[2].send(make_write(2, 2, 2));
    wait_cycles(300);
    partners[0].send(tlp_mem_read(UNCLAIMED_MEMORY, 1, HOST_RID, next_tag(0)));
    partners[2].send(make_read(2, 2, 1));
    wait_cycles(300);
    partners[0].send(bad_length_write(0, 3));
    partners[2].send(bad_length_write(2, 0));
    settle_errors();
  end
  model_close();

  // Messages from below: dropped while SERR# Enable of the bridge is clear, then forwarded
  set_reporting(0, 4'h0, 1'b0);
  set_reporting(2, 4'h0, 1'b0);
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_COR));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_NONFATAL));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_FATAL));
  settle_errors();
  set_bridge_serr(5, 1'b1);
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_COR));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_NONFATAL));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_FATAL));
  model_close();
  check_err_counter(AXI_INT_FWD_DROP, model_env.model.err_fwd_drops, "INT_ERR_FWD_DROP");
endtask

// ============================================================================
// Downstream Port Containment by each cause, with traffic in flight
// ============================================================================
task automatic dpc_case(input int port, input int cause, input bit abort);
  bit ok;
  logic [31:0] status;

  // A message that triggers containment is not forwarded, even with SERR# Enable set
  set_dpc(port, (cause == 1) ? 2'b10 : 2'b01, abort, cause[0]);
  set_bridge_serr(port, cause == 1 || cause == 2);
  partners[port].auto_complete = 1'b1;

  // Long writes and reads from the host and writes from the drive keep the port busy
  fork
    begin
      for (int index = 0; index < 40; index++) begin
        partners[0].send(make_write(0, port, 128));
        partners[0].send(make_read(0, port, 16));
        partners[port].send(make_write(port, 0, 32));
        while (partners[0].tx_q.size() > 4) @(posedge clk);
      end
    end
    begin
      wait_cycles(400);
      wait_until_tx_busy(port, 5000);
      tb_note($sformatf("port %0d: containment cause %0d", port, cause));
      case (cause)
        0: send_next(port, bad_length_write(port, 0));
        1: send_next(port, err_message(port, gsw_model_pkg::MSG_ERR_NONFATAL));
        2: send_next(port, err_message(port, gsw_model_pkg::MSG_ERR_FATAL));
        default: phys[port].link_down(300);
      endcase
    end
  join
  wait_cycles(400);
  partners[port].tx_q.delete();
  if (!model_env.model.contained[port]) tb_error($sformatf("port %0d: the model saw no trigger", port));
  check_err_regs(port);
  axi_read(AXI_PORT_BASE + 16'(port * 'h100), status);
  if (!status[9]) tb_error($sformatf("port %0d: PORT_STATUS %08h does not show containment", port, status));

  // Requests routed to the contained port are answered by the switch
  for (int index = 0; index < 4; index++) begin
    partners[0].send(make_read(0, port, 4));
    partners[0].send(make_write(0, port, 4));
  end
  settle_errors();

  // Release and relink
  tb_note($sformatf("port %0d: release", port));
  release_dpc(port);
  wait_links_active(8'(1 << port), 20000, ok);
  tb_note($sformatf("port %0d: link active again", port));
  for (int index = 0; index < 6; index++) begin
    partners[0].send(make_write(0, port, 16));
    partners[0].send(make_read(0, port, 8));
  end
  settle_errors();
  check_err_regs(port);
endtask

task automatic test_dpc_contain();
  int only;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // +DPC_CAUSE=n runs one cause alone
  only = -1;
  void'($value$plusargs("DPC_CAUSE=%d", only));
  for (int cause = 0; cause < 4; cause++) begin
    if (only < 0 || only == cause) dpc_case(cause + 1, cause, !cause[0]);
  end
  model_close();
  check_err_counter(AXI_INT_CA_CPL, delivered_with_status(STATUS_CA), "INT_CA_CPL");
  check_credits_restored();
endtask

// ============================================================================
// Access control
// ============================================================================
task automatic test_acs_checks();
  gsw_tlp tlp;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Redirect of a peer-to-peer request and completion to port 0
  set_acs(2, 5'b00100);
  set_acs(3, 5'b01000);
  partners[2].send(make_write(2, 5, 8));
  partners[2].send(make_read(2, 5, 4));
  partners[3].send(tlp_completion(source_rid(3), STATUS_SC, source_rid(6), 8'h21, 7'h0, 12'd4,
                                  '{32'hC0DE_0001}));
  tlp = tlp_completion(source_rid(3), STATUS_SC, source_rid(6), 8'h22, 7'h0, 12'd4,
                       '{32'hC0DE_0002});
  tlp_set_attr(tlp, 1'b1, 1'b0);
  partners[3].send(tlp);

  // Upstream forwarding of a request to the port's own window
  set_acs(6, 5'b10000);
  partners[6].send(make_write(6, 6, 4));

  // Source validation: posted dropped, non-posted aborted, both logged
  set_acs(4, 5'b00001);
  tlp = make_write(4, 0, 4);
  tlp.hdr[1][31:24] = FOREIGN_BUS;
  partners[4].send(tlp);
  tlp = make_read(4, 0, 4);
  tlp.hdr[1][31:24] = FOREIGN_BUS;
  partners[4].send(tlp);
  partners[4].send(make_write(4, 0, 4));

  // Translation blocking
  set_acs(5, 5'b00010);
  tlp = make_read(5, 0, 4);
  tlp.hdr[0][11:10] = 2'b01;
  partners[5].send(tlp);
  tlp = make_write(5, 1, 4);
  tlp.hdr[0][11:10] = 2'b10;
  partners[5].send(tlp);
  partners[5].send(make_write(5, 1, 4));
  model_close();
  for (int bridge = 2; bridge <= 6; bridge++) check_err_regs(bridge);

  // Posted requests that fail a check are counted where posted Unsupported Requests are
  check_err_counter(AXI_INT_P_DROP, model_env.model.acs_drops[4] + model_env.model.acs_drops[5] +
                    model_env.model.posted_ur_drops[6], "INT_POSTED_DROP");
  check_err_counter(AXI_INT_CA_CPL, delivered_with_status(STATUS_CA), "INT_CA_CPL");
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
// ECRC digest round trip
// ============================================================================
function automatic gsw_tlp with_digest(input gsw_tlp tlp, input bit [31:0] digest);
  tlp.hdr[0][15] = 1'b1;
  tlp.digest     = digest;
  return tlp;
endfunction

task automatic test_ecrc_digest();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  partners[0].send(with_digest(make_write(0, 3, 16), 32'hEC00_0001));
  partners[0].send(with_digest(make_write(0, 4, 64, 0, 1'b1), 32'hEC00_0002));
  partners[0].send(with_digest(make_read(0, 2, 8), 32'hEC00_0003));
  partners[0].send(with_digest(make_read(0, 5, 8, 0, 1'b1), 32'hEC00_0004));
  partners[5].send(with_digest(make_write(5, 0, 1), 32'hEC00_0005));
  partners[5].send(with_digest(make_write(5, 1, 128, 0, 1'b1), 32'hEC00_0006));
  partners[3].send(with_digest(tlp_completion(source_rid(3), STATUS_SC, HOST_RID, 8'h40, 7'h0,
                                              12'd8, '{32'h1, 32'h2}), 32'hEC00_0007));
  partners[0].send(with_digest(tlp_cfg(1'b0, 1'b1, port_bus(2), 5'd0, 3'd0, 'h00, HOST_RID,
                                       next_tag(0)), 32'hEC00_0008));
  partners[0].send(with_digest(tlp_cfg(1'b1, 1'b1, port_bus(4), 5'd0, 3'd0, 'h10, HOST_RID,
                                       next_tag(0), 32'h1234_0000), 32'hEC00_0009));
  model_close();
endtask

// ============================================================================
// Link-down under congestion (R11)
// ============================================================================
task automatic test_linkdown_congestion();
  int held;

  partners[7].set_credits(0, CLASS_P, 8, 128);
  partners[7].withhold[0][int'(CLASS_P)] = 1'b1;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Writes to port 7 fill the shared pool and then the reserves
  for (int round = 0; round < 110; round++) begin
    for (int port = 0; port < 7; port++) begin
      partners[port].send(make_write(port, 7, 64));
    end
  end
  wait_cycles(20000);

  // Port 2 drops its link with writes still charged to its reserve
  held = 0;
  for (int index = 0; index < model_env.sb.pending[7].size(); index++) begin
    if (model_env.sb.pending[7][index].src == 2) held++;
  end
  $display("NOTE  port 2 has %0d writes queued for port 7 at its link-down", held);
  phys[2].link_down(200);
  for (int port = 0; port < 7; port++) partners[port].tx_q.delete();
  wait_cycles(3000);
  $display("NOTE  port 2 relinked with PH %0d PD %0d advertised", partners[2].init_hdr[0][0],
           partners[2].init_data[0][0]);

  // New traffic from port 2 flows under its reduced advertisement, also into the
  // congested port, which must not take more than the buffer backs
  for (int index = 0; index < 60; index++) partners[2].send(make_write(2, 3, 64));
  for (int index = 0; index < 80; index++) partners[2].send(make_write(2, 7, 64));
  wait_cycles(8000);

  // Port 7 takes its writes, and every credit returns
  partners[7].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[7].release_held(0, CLASS_P);
  model_close(200000);
  check_err_regs(2);
  check_credits_restored();
endtask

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
// Upstream link-down with TLPs in flight (R14)
// ============================================================================
task automatic test_upstream_linkdown_flight();
  bit ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  fork
    random_traffic(400, 50);
    begin
      wait_cycles(1500);
      phys[0].link_down(400);
    end
  join
  for (int port = 0; port < NUM_PORTS; port++) partners[port].tx_q.delete();
  wait_links_active('1, 40000, ok);
  if (!ok) return;

  // Completions the host took before the link-down must not answer the new configuration reads
  partners[0].rx_q.delete();
  enumerate_full();
  auto_complete_all(1'b1);
  random_traffic(300, 30);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Random mix with errors and containment
// ============================================================================
task automatic test_random_mix_err();
  bit ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_reporting(0, 4'b0110, 1'b0);
  set_reporting(5, 4'b0110, 1'b1);
  set_dpc(3, 2'b01, $urandom_range(1));
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = $urandom_range(5);
    phys[port].tx_lcrc_per_mille = $urandom_range(5);
  end
  fork
    random_traffic(1500, 30, '1, 8);
    begin
      gsw_tlp tlp;
      for (int round = 0; round < 6; round++) begin
        wait_cycles(1000 + $urandom_range(2000));
        tlp = make_write(5, 0, 8);
        tlp_set_poisoned(tlp);
        partners[5].send(tlp);
        partners[0].send(tlp_mem_write(UNCLAIMED_MEMORY, pattern(2, 32'h99), HOST_RID,
                                       next_tag(0)));
        partners[6].send(bad_length_write(6, 1));
      end
    end
    begin
      wait_cycles(4000);
      phys[3].link_down(200);
      wait_cycles(3000);
      release_dpc(3);
    end
  join
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = 0;
    phys[port].tx_lcrc_per_mille = 0;
  end
  wait_links_active('1, 40000, ok);
  model_close(200000);
  check_err_regs(0);
  check_err_regs(3);
  check_err_regs(5);
  check_err_regs(6);
endtask

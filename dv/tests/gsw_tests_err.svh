// ============================================================================
// gsw_tests_err.svh : top-level tests of errors and containment
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Malformed and poisoned TLPs
// ============================================================================
task automatic test_malformed();
  gsw_tlp tlp;

  bring_up();
  keep_received(1'b0);

  // TC7 leaves the VC0 map of bridge 3 with no VC1 to take it
  host_cfg_write(3, CFG_VC0_CTRL, 32'h0000_007F);

  // Length field against payload, both ways, and a payload over 512 bytes
  tlp = make_write(0, 2, 8);
  tlp.hdr[0][9:0] = 10'd9;
  partners[0].send(tlp);
  tlp = make_write(0, 2, 8);
  tlp.hdr[0][9:0] = 10'd7;
  partners[0].send(tlp);
  partners[0].send(make_write(0, 2, 132));
  tlp = make_read(0, 2, 4);
  tlp.payload.push_back(32'h0BAD_0BAD);
  partners[0].send(tlp);

  // Unmapped TCs at the egress and at the ingress, and a configuration request on TC1
  partners[0].send(make_write(0, 3, 4, 7));
  partners[3].send(make_write(3, 0, 4, 7));
  partners[3].send(make_read(3, 0, 4, 7));
  partners[0].send(make_write(0, 5, 4, 7));
  tlp = tlp_cfg(1'b0, 1'b1, INTERNAL_BUS, 5'd1, 3'd0, 'h00, HOST_RID, next_tag(0));
  tlp.hdr[0][22:20] = 3'd1;
  partners[0].send(tlp);

  // A TLP prefix ahead of a one-DW write
  send_raw(0, 32'h9000_0000, {FMT_3DW_DATA, TYPE_MRD, 24'h00_0001}, {HOST_RID, 8'h00, 8'h0F}, 2,
           port_window(2));

  // Poisoned TLPs are forwarded unchanged
  tlp = make_write(0, 4, 16);
  tlp_set_poisoned(tlp);
  partners[0].send(tlp);
  tlp = make_write(6, 0, 3);
  tlp_set_poisoned(tlp);
  partners[6].send(tlp);

  // Traffic after the errors still flows
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].send(make_write(port, other_port(port), random_length()));
  end
  model_close();
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int          CFG_AER_UNC_MASK = 'h148;
localparam int          CFG_AER_UNC_SEV  = 'h14C;
localparam int          CFG_AER_COR_MASK = 'h154;
localparam logic [15:0] AXI_INT_FWD_DROP = 16'h004C;

// ============================================================================
// Wait of a released or returning port
// ============================================================================
// Cycles from a LinkUp fall or a release request until the port no longer
// waits, for held old TLPs that are posted writes of the given payload from
// the given number of ingress ports without weights, one port flushed
function automatic int port_wait_bound(input int held, input int sources, input int payload_dws);
  int cells;
  int removal;
  cells   = (payload_dws + 7) / 8;
  removal = 16 + 6 * (cells > 4 ? (cells - 4 + 3) / 4 : 0);
  return 8 + held * sources * removal;
endfunction

// Cycles from a TLP's routing to the end of its ingress, for one of the
// given payload at the PHY rate (one beat in two on average)
function automatic int ingress_allowance(input int payload_dws);
  return 3 * ((payload_dws + 5 + 7) / 8) + 8;
endfunction

// Posted TLPs of a mark still held for the port: those whose first beat reached
// their ingress by the given cycle and that the port has not sent, less the drops
// it had counted at the mark and the TLPs lost in its transmit path before it.
// The latest end of ingress among them is returned beside the count.
function automatic int held_at_mark(input int port, input longint first_by,
                                    input logic [31:0] dropped, input int lost,
                                    output longint last_end);
  int held;
  held     = 0;
  last_end = -1;
  foreach (model_env.sb.pending[port][index]) begin
    gsw_model_pkg::gsw_ref_tlp owed;
    owed = model_env.sb.pending[port][index];
    if (gsw_model_pkg::drop_counter(owed) == gsw_model_pkg::DROP_PORT_POSTED &&
        owed.start_cycle <= first_by) begin
      held++;
      if (owed.routed_cycle > last_end) last_end = owed.routed_cycle;
    end
  end
  return held - int'(dropped) - lost;
endfunction

// TLPs of the port lost in its transmit path at link-downs so far, from the drop
// count read while the port is in DL_Active. Every stream that was flushed at the
// port must have had a later posted write sent there, because only a write that
// a later one has passed is known never to leave.
function automatic int path_losses(input int port, input logic [31:0] dropped);
  int lost;
  lost = model_env.sb.unsent_posted(port) - int'(dropped) + model_env.model.posted_ur_drops[port];
  if (lost < 0) begin
    tb_error($sformatf("port %0d: %0d posted drops counted for %0d writes not sent", port,
                       dropped, model_env.sb.unsent_posted(port)));
  end
  return lost;
endfunction

// Release with the port's drop count read in the cycle in which the write is
// taken, so that the count is the one at the mark
task automatic release_dpc_counted(input int bridge, output logic [31:0] dropped,
                                   output longint taken, output longint answered);
  fork
    release_dpc(bridge);
    axi_read(port_reg(bridge, PORT_POSTED_DROP), dropped);
  join
  taken    = model_env.axi_write_taken;
  answered = model_env.axi_write_answered;
  if (model_env.axi_read_taken != taken) begin
    tb_error($sformatf("port %0d: drop count read in cycle %0d, release taken in cycle %0d",
                       bridge, model_env.axi_read_taken, taken));
  end
endtask

task automatic check_all_err_regs();
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    check_err_regs(bridge);
  end
endtask

task automatic set_bridge_serr(input int bridge, input bit enable);
  err_cfg_write(bridge, CFG_BRIDGE_CTRL, {14'h0, enable, 17'h0}, 4'b0100);
endtask

function automatic gsw_tlp err_message(input int port, input bit [7:0] code);
  return tlp_message(code, ROUTE_TO_RC, source_rid(port), 8'h00);
endfunction

task automatic wait_until_tx_busy(input int port, input int unsigned timeout);
  repeat (timeout) begin
    if (model_env.tx_in_tlp[port]) return;
    @(posedge clk);
  end
  tb_error($sformatf("port %0d never started a TLP", port));
endtask

// ERR messages with one requester ID that left port 0 from a point of its log on
function automatic int messages_since(input int first, input bit [15:0] requester,
                                      input bit [7:0] code);
  int count;
  count = 0;
  for (int index = first; index < model_env.egress_log[0].size(); index++) begin
    if (model_env.egress_log[0][index].is_msg() && model_env.egress_log[0][index].msg_code() == code &&
        model_env.egress_log[0][index].requester_id() == requester) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int err_messages_since(input int first, input int bridge, input bit [7:0] code);
  return messages_since(first, bridge_id(bridge), code);
endfunction

// ERR_COR, ERR_NONFATAL and ERR_FATAL of a bridge, each within its bounds
task automatic check_err_messages(input int first, input int bridge, input int cor_min,
                                  input int cor_max, input int nonfatal, input int fatal_min,
                                  input int fatal_max, input string label);
  /*verilator no_inline_task*/
  int cor;
  int nonfatal_seen;
  int fatal;
  cor           = err_messages_since(first, bridge, gsw_model_pkg::MSG_ERR_COR);
  nonfatal_seen = err_messages_since(first, bridge, gsw_model_pkg::MSG_ERR_NONFATAL);
  fatal         = err_messages_since(first, bridge, gsw_model_pkg::MSG_ERR_FATAL);
  $display("NOTE  bridge %0d, %s: ERR_COR %0d, ERR_NONFATAL %0d, ERR_FATAL %0d", bridge, label,
           cor, nonfatal_seen, fatal);
  if (cor < cor_min || cor > cor_max || nonfatal_seen != nonfatal || fatal < fatal_min ||
      fatal > fatal_max) begin
    tb_error($sformatf("bridge %0d, %s: ERR_COR %0d ERR_NONFATAL %0d ERR_FATAL %0d, expected %0d..%0d, %0d and %0d..%0d",
                       bridge, label, cor, nonfatal_seen, fatal, cor_min, cor_max, nonfatal,
                       fatal_min, fatal_max));
  end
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
  check_port_counters();
  model_close();
  check_all_err_regs();

  // Status clears by writing ones; the sticky masks and pointers stay
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) clear_err_status(bridge);
  check_all_err_regs();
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

  // Messages from below: dropped while SERR# Enable is clear, then forwarded with it set in
  // bridge 5 and bridge 0
  set_reporting(0, 4'h0, 1'b0);
  set_reporting(2, 4'h0, 1'b0);
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_COR));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_NONFATAL));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_FATAL));
  settle_errors();
  set_bridge_serr(5, 1'b1);
  set_bridge_serr(0, 1'b1);
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_COR));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_NONFATAL));
  partners[5].send(err_message(5, gsw_model_pkg::MSG_ERR_FATAL));
  model_close();
  check_err_counter(AXI_INT_FWD_DROP, model_env.model.err_fwd_drops, "INT_ERR_FWD_DROP");
endtask

// ============================================================================
// SERR# Enable of both bridges
// ============================================================================
// Each message from below port p is forwarded only with SERR# Enable set in
// bridge p and bridge 0, and is otherwise dropped and counted
task automatic test_err_serr_both();
  bit [7:0]  codes[3] = '{gsw_model_pkg::MSG_ERR_COR, gsw_model_pkg::MSG_ERR_NONFATAL,
                          gsw_model_pkg::MSG_ERR_FATAL};
  int        ports[2] = '{2, 6};
  bit [31:0] drops_before;
  int        drops_expected;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  axi_read(AXI_INT_FWD_DROP, drops_before);
  drops_expected = 0;

  for (int combo = 0; combo < 8; combo++) begin
    int  port;
    bit  forward;
    int  mark;
    port    = ports[combo[2]];
    forward = combo[0] && combo[1];
    set_bridge_serr(port, combo[0]);
    set_bridge_serr(0, combo[1]);
    mark = model_env.egress_log[0].size();
    foreach (codes[index]) begin
      partners[port].send(err_message(port, codes[index]));
    end
    settle_errors();

    foreach (codes[index]) begin
      int seen;
      seen = messages_since(mark, source_rid(port), codes[index]);
      if (seen != int'(forward)) begin
        tb_error($sformatf("port %0d, SERR# Enable %0d at bridge %0d and %0d at bridge 0: message %02h forwarded %0d times, expected %0d",
                           port, combo[0], port, combo[1], codes[index], seen, forward));
      end
    end
    if (!forward) drops_expected += 3;
  end
  model_close();

  if (model_env.model.err_fwd_drops != drops_expected) begin
    tb_error($sformatf("the model counted %0d dropped messages, expected %0d",
                       model_env.model.err_fwd_drops, drops_expected));
  end
  check_counter(AXI_INT_FWD_DROP, drops_before, drops_expected, "INT_ERR_FWD_DROP");
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) check_err_regs(bridge);
endtask

// ============================================================================
// Downstream Port Containment by each cause, with traffic in flight
// ============================================================================
task automatic dpc_case(input int port, input int cause, input bit abort);
  bit ok;
  logic [31:0] status;
  int          mark;

  // A message that triggers containment is not forwarded, even with SERR# Enable set.
  // Every reporting enable is set: the trigger alone reports, by ERR_COR when enabled.
  set_dpc(port, (cause == 1) ? 2'b10 : 2'b01, abort, cause[0]);
  set_bridge_serr(port, cause == 1 || cause == 2);
  set_reporting(port, 4'hF, 1'b1);
  partners[port].auto_complete = 1'b1;
  mark = model_env.egress_log[0].size();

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

  check_err_messages(mark, port, cause[0], cause[0], 0, 0, 0, "containment");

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
  set_reporting(port, 4'h0, 1'b0);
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
  check_port_counters(200000);
  model_close(200000);
  check_err_regs(0);
  check_err_regs(3);
  check_err_regs(5);
  check_err_regs(6);
endtask

// ============================================================================
// Error messages of a bridge whose own error triggers containment
// ============================================================================
// Every reporting enable of the bridge set, Advisory Non-Fatal Error unmasked
task automatic own_error_setup(input int port, input bit [1:0] trigger, input bit err_cor);
  set_reporting(port, 4'hF, 1'b1);
  err_cfg_write(port, CFG_AER_COR_MASK, 32'h0, 4'hF);
  set_dpc(port, trigger, 1'b0, err_cor);
endtask

// A TLP taken by the port, then LinkUp falls after a gap of cycles (+OWN_ERROR_GAP=n).
// The TLP has ended before the fall, so it is received whatever the gap.
task automatic send_then_link_down(input int port, input gsw_tlp tlp);
  int taken;
  int gap;
  gap = 0;
  void'($value$plusargs("OWN_ERROR_GAP=%d", gap));
  taken = model_env.ingress_log[port].size();
  send_next(port, tlp);
  repeat (20000) begin
    if (model_env.ingress_log[port].size() != taken) break;
    @(posedge clk);
  end
  if (model_env.ingress_log[port].size() == taken) begin
    tb_error($sformatf("port %0d never took %s", port, tlp.sprint()));
  end
  wait_cycles(gap);
  phys[port].link_down(200);
endtask

function automatic gsw_tlp posted_ur(input int port);
  return make_write(port, port, 4);
endfunction

function automatic gsw_tlp poisoned_write(input int port);
  gsw_tlp tlp;
  tlp = make_write(port, 0, 8);
  tlp_set_poisoned(tlp);
  return tlp;
endfunction

task automatic release_contained();
  bit ok;
  for (int port = 1; port < NUM_PORTS; port++) begin
    if (model_env.model.contained[port]) release_dpc(port);
  end
  wait_links_active('1, 40000, ok);
  for (int port = 1; port < NUM_PORTS; port++) begin
    set_dpc(port, 2'b00, 1'b0, 1'b0);
    set_reporting(port, 4'h0, 1'b0);
  end
endtask

task automatic test_dpc_own_error_msg();
  int          mark;
  logic [31:0] status;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // One case a port: Trigger Enable, DPC ERR_COR Enable and the errors
  own_error_setup(1, 2'b01, 1'b1);
  own_error_setup(2, 2'b10, 1'b0);
  own_error_setup(3, 2'b01, 1'b0);
  own_error_setup(4, 2'b10, 1'b1);
  own_error_setup(5, 2'b01, 1'b1);
  err_cfg_write(5, CFG_AER_UNC_SEV, gsw_model_pkg::UNC_SEV_RESET | 32'h0000_1000, 4'hF);
  own_error_setup(6, 2'b01, 1'b1);
  own_error_setup(7, 2'b10, 1'b1);
  settle_errors();
  mark = model_env.egress_log[0].size();

  tb_note("fatal, non-fatal and Surprise Down triggers");
  send_next(1, bad_length_write(1, 0));
  send_next(2, posted_ur(2));
  send_next(3, bad_length_write(3, 0));
  send_next(3, posted_ur(3));
  send_next(4, bad_length_write(4, 0));
  send_next(4, poisoned_write(4));
  send_next(5, poisoned_write(5));
  send_then_link_down(6, posted_ur(6));
  phys[7].link_down(200);
  settle_errors();

  // Malformed, fatal: only the trigger's ERR_COR
  check_err_messages(mark, 1, 1, 1, 0, 0, 0, "Malformed TLP, Trigger Enable 01");
  // Posted Unsupported Request, non-fatal and not advisory: no message at all
  check_err_messages(mark, 2, 0, 0, 0, 0, 0, "posted UR, Trigger Enable 10");
  // A non-fatal error that does not trigger, then a fatal one that does
  check_err_messages(mark, 3, 0, 0, 1, 0, 0, "posted UR and Malformed TLP, Trigger Enable 01");
  // An advisory error, then a trigger: two ERR_COR requests that may merge
  check_err_messages(mark, 4, 1, 2, 0, 0, 0, "Poisoned TLP and Malformed TLP, Trigger Enable 10");
  // Poisoned TLP made fatal: it triggers and is still forwarded
  check_err_messages(mark, 5, 1, 1, 0, 0, 0, "fatal Poisoned TLP, Trigger Enable 01");
  // Posted UR and Surprise Down one or two cycles apart
  check_err_messages(mark, 6, 1, 1, 1, 0, 0, "posted UR with Surprise Down, Trigger Enable 01");
  // Surprise Down alone
  check_err_messages(mark, 7, 1, 1, 0, 0, 0, "Surprise Down, Trigger Enable 10");
  for (int port = 1; port < NUM_PORTS; port++) begin
    if (!model_env.model.contained[port]) begin
      tb_error($sformatf("port %0d: the model saw no containment", port));
    end
    if (port != 6) check_err_regs(port);
  end

  // The two errors of port 6 may reach the error units in either order
  axi_read(cfg_window(6, CFG_AER_UNC_STS), status);
  if (status[gsw_model_pkg::UNC_UNSUPPORTED] !== 1'b1 || status[gsw_model_pkg::UNC_SURPRISE_DOWN] !== 1'b1) begin
    tb_error($sformatf("bridge 6: Uncorrectable Error Status %08h lacks UR or Surprise Down", status));
  end
  check_cfg_window(6, CFG_DPC_STS);
  release_contained();

  // An error that meets Trigger Enable just after a trigger: the switch may take
  // both into one trigger or report the later one at the contained port
  own_error_setup(1, 2'b01, 1'b0);
  own_error_setup(2, 2'b00, 1'b1);
  own_error_setup(3, 2'b10, 1'b0);
  err_cfg_write(3, CFG_AER_UNC_MASK, 32'h0000_0020, 4'hF);
  settle_errors();
  mark = model_env.egress_log[0].size();

  tb_note("an error at a contained port, no trigger, and a masked Surprise Down");
  send_then_link_down(1, bad_length_write(1, 0));
  send_next(2, bad_length_write(2, 0));
  phys[3].link_down(200);
  settle_errors();

  check_err_messages(mark, 1, 0, 0, 0, 0, 1, "Malformed TLP with Surprise Down, Trigger Enable 01");
  check_err_messages(mark, 2, 0, 0, 0, 1, 1, "Malformed TLP, Trigger Enable 00");
  check_err_messages(mark, 3, 0, 0, 0, 0, 0, "masked Surprise Down, Trigger Enable 10");
  if (!model_env.model.contained[1] || model_env.model.contained[2] || !model_env.model.contained[3]) begin
    tb_error("containment of ports 1 to 3 is not 1, 0, 1 in the model");
  end
  axi_read(cfg_window(1, CFG_AER_UNC_STS), status);
  if (status[gsw_model_pkg::UNC_MALFORMED] !== 1'b1 || status[gsw_model_pkg::UNC_SURPRISE_DOWN] !== 1'b1) begin
    tb_error($sformatf("bridge 1: Uncorrectable Error Status %08h lacks Malformed TLP or Surprise Down",
                       status));
  end
  check_cfg_window(1, CFG_DPC_STS);
  check_err_regs(2);
  check_err_regs(3);
  release_contained();

  // Traffic flows through every port again
  random_traffic(300, 30);
  model_close(60000);
endtask

// ============================================================================
// AER status through the AXI window
// ============================================================================
// A write to Interrupt Pin, which is read-only, must not clear Poisoned TLP status
task automatic test_aer_axi_writes();
  gsw_tlp    tlp;
  bit [31:0] value;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  tlp = make_write(2, 0, 8);
  tlp_set_poisoned(tlp);
  partners[2].send(tlp);
  settle_errors();

  err_cfg_write(2, 'h3C, 32'h0000_FF00, 4'b0010);
  host_cfg_read(2, CFG_AER_UNC_STS, value);
  host_cfg_read(2, CFG_AER_COR_STS, value);
  check_err_regs(2);
  model_close(100000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int UPSTREAM_MSG_QUEUE = 4;
localparam int ERR_FWD_QUEUE      = 8;

// ============================================================================
// ERR forwarding queue full
// ============================================================================
// ERR_COR messages from port 3, each with its own requester ID, arrive while
// port 0 has no posted credits. The forwarding queue and the message queue
// fill, and every later message is dropped and counted. Once credits return,
// the kept messages leave in arrival order and the dropped ones never do.
task automatic test_err_fwd_full();
  localparam int BURST = 24;
  gsw_model_pkg::gsw_ref_tlp found[$];
  bit [15:0] requester[BURST];
  bit [31:0] drops_before;
  bit [31:0] drops;
  int        mark;
  int        kept;

  upstream_posted_limit();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_bridge_serr(3, 1'b1);
  set_bridge_serr(0, 1'b1);
  upstream_posted_exhaust();
  axi_read(AXI_INT_FWD_DROP, drops_before);
  mark = model_env.egress_log[0].size();

  for (int index = 0; index < BURST; index++) begin
    requester[index] = {port_bus(3), 8'(index)};
    partners[3].send(tlp_message(gsw_model_pkg::MSG_ERR_COR, ROUTE_TO_RC, requester[index]));
  end
  settle(4000);
  wait_cycles(500);
  upstream_messages(mark, gsw_model_pkg::MSG_ERR_COR, gsw_model_pkg::MSG_ERR_COR, found);
  if (found.size() != 0) begin
    tb_error($sformatf("%0d ERR_COR left port 0 without posted credits", found.size()));
  end
  axi_read(AXI_INT_FWD_DROP, drops);
  drops -= drops_before;

  // The model keeps no queue depth, so the burst's messages are made optional
  // there and judged here against the counter
  for (int index = 0; index < model_env.sb.pending[0].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp owed;
    owed = model_env.sb.pending[0][index];
    if (owed.src == gsw_model_pkg::SRC_INTERNAL && owed.is_msg() &&
        owed.msg_code() == gsw_model_pkg::MSG_ERR_COR &&
        owed.requester_id()[15:8] == port_bus(3)) begin
      owed.optional = 1'b1;
    end
  end

  upstream_posted_release();
  settle(20000);
  wait_cycles(500);
  upstream_messages(mark, gsw_model_pkg::MSG_ERR_COR, gsw_model_pkg::MSG_ERR_COR, found);
  kept = found.size();
  $display("NOTE  %0d of %0d forwarded ERR_COR kept, %0d dropped", kept, BURST, drops);
  if (kept + int'(drops) != BURST) begin
    tb_error($sformatf("%0d forwarded and %0d counted as dropped of %0d sent", kept, drops,
                       BURST));
  end
  if (drops == 0 || kept < ERR_FWD_QUEUE + UPSTREAM_MSG_QUEUE) begin
    tb_error($sformatf("%0d kept and %0d dropped, expected at least %0d kept and a drop", kept,
                       drops, ERR_FWD_QUEUE + UPSTREAM_MSG_QUEUE));
  end
  foreach (found[index]) begin
    if (found[index].requester_id() != requester[index]) begin
      tb_error($sformatf("forwarded ERR_COR %0d has requester %04h, expected %04h", index,
                         found[index].requester_id(), requester[index]));
    end
  end
  model_close();
endtask

// ============================================================================
// DPC release while the flush is in progress
// ============================================================================
// Port 3 is contained by a malformed TLP. Long writes from four ports keep
// reaching it while software releases it. Trigger Status reads 0 at once, and
// containment ends while the writes still arrive, within the wait bound for
// the old writes held at the release. The port then relinks and carries
// traffic.
localparam int DPC_FLOOD_DWS = 128;

// Cycles from the end of the wait to link_disable_o falling
localparam int DPC_OUTPUT_LAG = 4;

bit     flooding;
longint dpc_released_at;

task automatic dpc_watch_release(input int port);
  dpc_released_at = -1;
  while (link_disable[port] === 1'b1) @(posedge clk);
  dpc_released_at = model_env.cycle;
endtask

task automatic test_dpc_release_wait();
  localparam int PORT = 3;
  int          sources[4] = '{0, 1, 2, 4};
  logic [31:0] status;
  logic [31:0] dropped;
  bit          ok;
  longint      taken;
  longint      answered;
  longint      last_end;
  longint      start;
  int          held;
  int          lost;
  int          bound;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_dpc(PORT, 2'b01, 1'b0);
  send_next(PORT, bad_length_write(PORT, 0));
  settle_errors();
  if (!model_env.model.contained[PORT]) tb_error("the model saw no trigger");
  axi_read(port_reg(PORT, 16'h0000), status);
  if (!status[9]) tb_error($sformatf("PORT_STATUS %08h does not show containment", status));

  // Writes keep arriving for the contained port. The flag is a module
  // variable because a forked process may hold its own copy of a local.
  flooding = 1'b1;
  fork
    while (flooding) begin
      foreach (sources[index]) begin
        if (partners[sources[index]].tx_q.size() < 3) begin
          partners[sources[index]].send(make_write(sources[index], PORT, DPC_FLOOD_DWS));
        end
      end
      @(posedge clk);
    end
  join_none
  wait_cycles(600);

  // Release while the writes go on
  fork
    dpc_watch_release(PORT);
  join_none
  release_dpc_counted(PORT, dropped, taken, answered);
  check_cfg_window(PORT, CFG_DPC_STS);
  while (model_env.cycle < answered + ingress_allowance(DPC_FLOOD_DWS)) @(posedge clk);
  held = held_at_mark(PORT, answered, dropped, 0, last_end);
  while (dpc_released_at < 0 && model_env.cycle - taken < 40000) @(posedge clk);
  if (dpc_released_at < 0) begin
    tb_error($sformatf("port %0d still contained %0d cycles after the release", PORT,
                       model_env.cycle - taken));
  end
  axi_read(port_reg(PORT, 16'h0000), status);
  if (status[9]) tb_error($sformatf("PORT_STATUS %08h still contained after the release", status));

  // The link returns while the writes still arrive
  wait_links_active(8'(1 << PORT), 20000, ok);
  wait_cycles(400);
  flooding = 1'b0;
  settle_errors();
  wait_links_active(8'(1 << PORT), 20000, ok);

  // The wait is held to the bound once the writes lost in the transmit path
  // at the containment are known. A write from each source passes what the
  // port dropped.
  foreach (sources[index]) begin
    partners[sources[index]].send(make_write(sources[index], PORT, 1));
  end
  settle_errors();
  axi_read(port_reg(PORT, PORT_POSTED_DROP), status);
  lost  = path_losses(PORT, status);
  held -= lost;
  start = (last_end > taken) ? last_end : taken;
  bound = port_wait_bound(held, $size(sources), DPC_FLOOD_DWS) + DPC_OUTPUT_LAG;
  if (dpc_released_at >= 0) begin
    $display("NOTE  containment of port %0d ended %0d cycles after the release was taken, %0d after the last old write ended, bound %0d for %0d old writes (%0d lost in the transmit path)",
             PORT, dpc_released_at - taken, dpc_released_at - start, bound, held, lost);
    if (dpc_released_at - start > bound) begin
      tb_error($sformatf("port %0d released %0d cycles after the last old write ended, bound %0d",
                         PORT, dpc_released_at - start, bound));
    end
  end
  for (int index = 0; index < 6; index++) begin
    partners[0].send(make_write(0, PORT, 16));
    partners[0].send(make_read(0, PORT, 8));
  end
  settle_errors();
  check_err_regs(PORT);
  model_close();
endtask

// ============================================================================
// Settings
// ============================================================================
// Cycles from the end of a port's wait to link_disable_o falling or to the
// link control leaving DL_Inactive
localparam int PORT_OUTPUT_LAG = 4;

longint port_back_at;

// ============================================================================
// Release and return of a port under a continuous stream
// ============================================================================
// One-DW writes stream from port 3 to port 5 and from port 0 to port 4. Each
// target is contained and released, and later loses LinkUp and gets it back,
// while its stream goes on. The wait from the release request to
// link_disable_o falling, and from the fall of LinkUp to the port leaving
// DL_Inactive, is held to the bound computed for the old TLPs still held at
// the mark. Only the target's own stream reaches it, so one ingress port
// feeds it.
task automatic port_stream(input int source, input int target);
  while (port_streaming) begin
    if (partners[source].tx_q.size() < 2) partners[source].send(make_write(source, target, 1));
    @(posedge clk);
  end
endtask

function automatic bit port_back(input int target, input bit on_release);
  return on_release ? link_disable[target] !== 1'b1 : model_env.switch_dl[target] != DL_INACTIVE;
endfunction

// Cycle at which the port was back, found by a process that runs beside the
// test from before the mark
task automatic port_watch(input int target, input bit on_release);
  port_back_at = -1;
  while (port_back(target, on_release)) @(posedge clk);
  while (!port_back(target, on_release)) @(posedge clk);
  port_back_at = model_env.cycle;
endtask

// The wait runs while the stream goes on. A port still held when the limit
// runs out is an error, and the stream is stopped to see what follows.
task automatic wait_port_back(input string what, input int target, input longint start);
  while (port_back_at < 0 && model_env.cycle - start < PORT_STREAM_LIMIT) @(posedge clk);
  if (port_back_at >= 0) return;
  tb_error($sformatf("port %0d: not %s within %0d cycles of the stream", target, what,
                     PORT_STREAM_LIMIT));
  port_streaming = 1'b0;
  start          = model_env.cycle;
  while (port_back_at < 0 && model_env.cycle - start < PORT_STREAM_LIMIT) @(posedge clk);
  $display("NOTE  port %0d: %s %0d cycles after the stream stopped%s", target, what,
           model_env.cycle - start, port_back_at >= 0 ? "" : " (not yet)");
endtask

// The bound runs from the later of the mark and the end of ingress of the last
// old write, or from the mark to LinkUp rising where that is later
task automatic check_port_wait(input string what, input int target, input longint mark,
                               input longint last_end, input longint rise,
                               input longint back_at, input int held, input int lost);
  longint start;
  longint bound;
  if (back_at < 0) return;
  start = (last_end > mark) ? last_end : mark;
  bound = port_wait_bound(held, 1, 1);
  if (rise - start > bound) bound = rise - start;
  bound += PORT_OUTPUT_LAG;
  $display("NOTE  port %0d: %s %0d cycles after the mark, %0d after the last old write ended, bound %0d for %0d old writes (%0d lost in the transmit path)",
           target, what, back_at - mark, back_at - start, bound, held, lost);
  if (back_at - start > bound) begin
    tb_error($sformatf("port %0d: %s %0d cycles after the last old write ended, bound %0d",
                       target, what, back_at - start, bound));
  end
endtask

task automatic port_stream_round(input int source, input int target);
  logic [31:0] status;
  logic [31:0] dropped;
  longint      taken;
  longint      answered;
  longint      release_end;
  longint      released_at;
  longint      fall;
  longint      fall_end;
  longint      rise;
  int          release_held;
  int          release_lost;
  int          fall_held;
  int          fall_lost;
  bit          ok;

  port_streaming = 1'b1;
  fork
    port_stream(source, target);
  join_none
  wait_cycles(300);

  // Containment and its release
  send_next(target, bad_length_write(target, 0));
  wait_cycles(600);
  if (!model_env.model.contained[target]) tb_error($sformatf("port %0d not contained", target));
  fork
    port_watch(target, 1'b1);
  join_none
  release_dpc_counted(target, dropped, taken, answered);
  while (model_env.cycle < answered + ingress_allowance(1)) @(posedge clk);
  release_held = held_at_mark(target, answered, dropped, 0, release_end);
  wait_port_back("released", target, taken);
  released_at = port_back_at;
  wait_links_active(8'(1 << target), 20000, ok);
  wait_cycles(300);

  // LinkUp falls and rises. Containment is turned off first, because a
  // surprise link-down would trigger it again. The port has been in
  // DL_Active since the release, so the drop count read here is the one at
  // the fall, and the writes of the stream that it leaves uncounted and that
  // later writes have passed were lost at the containment.
  set_dpc(target, 2'b00, 1'b0);
  if (!port_streaming) begin
    port_streaming = 1'b1;
    fork
      port_stream(source, target);
    join_none
  end
  axi_read(port_reg(target, PORT_POSTED_DROP), dropped);
  release_lost  = path_losses(target, dropped);
  release_held -= release_lost;
  check_port_wait("released", target, taken, release_end, taken, released_at, release_held,
                  release_lost);
  fork
    port_watch(target, 1'b0);
  join_none
  phys[target].link_down(100);
  while (link_up[target] !== 1'b0) @(posedge clk);
  fall = model_env.cycle;
  while (model_env.cycle < fall + ingress_allowance(1)) @(posedge clk);
  fall_held = held_at_mark(target, fall, dropped, release_lost, fall_end);
  while (link_up[target] !== 1'b1 && model_env.cycle - fall < PORT_STREAM_LIMIT) @(posedge clk);
  rise = model_env.cycle;
  wait_port_back("out of DL_Inactive after LinkUp fell", target, fall);

  port_streaming = 1'b0;
  wait_links_active(8'(1 << target), 20000, ok);
  partners[source].send(make_write(source, target, 1));
  settle_errors();
  axi_read(port_reg(target, PORT_POSTED_DROP), status);
  fall_lost  = path_losses(target, status) - release_lost;
  fall_held -= fall_lost;
  check_port_wait("out of DL_Inactive after LinkUp fell", target, fall, fall_end, rise,
                  port_back_at, fall_held, fall_lost);
  axi_read(port_reg(target, 16'h0000), status);
  if (status[9]) tb_error($sformatf("port %0d still contained (%08h)", target, status));
endtask

task automatic test_empty_port_stream();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_dpc(5, 2'b01, 1'b0);
  port_stream_round(3, 5);
  set_dpc(4, 2'b01, 1'b0);
  port_stream_round(0, 4);
  check_err_regs(4);
  check_err_regs(5);
  model_close(60000);
endtask

// ============================================================================
// Forwarded ERR_COR when port 0 goes down
// ============================================================================
// Sixty ERR_COR from below port 4, each with its own requester ID, are
// forwarded with SERR# Enable set on bridges 4 and 0, and LinkUp of port 0
// falls a swept number of cycles after the last of them was sent. Every
// message must leave port 0 once or be counted in INT_UP_DROP or
// INT_ERR_FWD_DROP, and no assertion may fire. Half the rounds run with four
// slowly returned posted credits at port 0, so that messages queue up there.
localparam logic [15:0] AXI_INT_UP_DROP = 16'h0050;
localparam int          COR_PORT        = 4;
localparam int          COR_BURST       = 60;
localparam int          COR_DELAYS[7]   = '{20, 35, 50, 70, 100, 140, 200};

task automatic cor_upstream_credits(input bit slow);
  partners[0].set_credits(0, CLASS_P, slow ? 4 : 64, slow ? 64 : 512);
  partners[0].release_delay = slow ? 40 : 4;
endtask

task automatic cor_down_round(input int delay, input bit slow, input bit next_slow);
  gsw_model_pkg::gsw_ref_tlp found[$];
  bit [31:0] up_before;
  bit [31:0] fwd_before;
  bit [31:0] up_drops;
  bit [31:0] fwd_drops;
  int        copies[bit [15:0]];
  int        forwarded;
  int        accounted;
  int        mark;
  bit        ok;

  set_bridge_serr(COR_PORT, 1'b1);
  set_bridge_serr(0, 1'b1);
  axi_read(AXI_INT_UP_DROP, up_before);
  axi_read(AXI_INT_FWD_DROP, fwd_before);
  mark = model_env.egress_log[0].size();

  for (int index = 0; index < COR_BURST; index++) begin
    partners[COR_PORT].send(tlp_message(gsw_model_pkg::MSG_ERR_COR, ROUTE_TO_RC,
                                        {port_bus(COR_PORT), 8'(index)}));
  end
  while (partners[COR_PORT].tx_q.size() != 0 || partners[COR_PORT].tx_frame_active) begin
    @(posedge clk);
  end
  wait_cycles(delay);

  // The model keeps no queue depths, so the burst is judged here by the counters
  foreach (model_env.sb.pending[0][index]) begin
    gsw_model_pkg::gsw_ref_tlp owed;
    owed = model_env.sb.pending[0][index];
    if (owed.src == gsw_model_pkg::SRC_INTERNAL && owed.is_msg() &&
        owed.requester_id()[15:8] == port_bus(COR_PORT)) begin
      owed.optional = 1'b1;
    end
  end

  cor_upstream_credits(next_slow);
  phys[0].link_down(400);
  wait_cycles(1000);
  wait_links_active('1, 40000, ok);
  if (!ok) return;
  axi_read(AXI_INT_UP_DROP, up_drops);
  axi_read(AXI_INT_FWD_DROP, fwd_drops);
  up_drops  -= up_before;
  fwd_drops -= fwd_before;

  upstream_messages(mark, gsw_model_pkg::MSG_ERR_COR, gsw_model_pkg::MSG_ERR_COR, found);
  forwarded = 0;
  foreach (found[index]) begin
    if (found[index].requester_id()[15:8] == port_bus(COR_PORT)) begin
      forwarded++;
      copies[found[index].requester_id()]++;
      if (copies[found[index].requester_id()] == 2) begin
        tb_error($sformatf("ERR_COR of %04h forwarded twice", found[index].requester_id()));
      end
    end
  end
  $display("NOTE  fall %0d cycles after the burst%s: %0d forwarded, INT_UP_DROP %0d, INT_ERR_FWD_DROP %0d, %0d unaccounted",
           delay, slow ? ", slow credits" : "", forwarded, up_drops, fwd_drops,
           COR_BURST - forwarded - int'(up_drops) - int'(fwd_drops));
  // Messages that the transmit path of port 0 had taken when LinkUp fell are
  // lost uncounted, and the path holds at most PATH_BEATS one-beat messages
  accounted = forwarded + int'(up_drops) + int'(fwd_drops);
  if (accounted > COR_BURST || accounted < COR_BURST - gsw_model_pkg::PATH_BEATS) begin
    tb_error($sformatf("fall %0d cycles after the burst: %0d forwarded, %0d and %0d counted, of %0d",
                       delay, forwarded, up_drops, fwd_drops, COR_BURST));
  end

  partners[0].rx_q.delete();
  enumerate_full();
endtask

task automatic test_err_cor_upstream_down();
  cor_upstream_credits(1'b0);
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int mode = 0; mode < 2; mode++) begin
    foreach (COR_DELAYS[index]) begin
      bit last;
      last = index == $size(COR_DELAYS) - 1;
      cor_down_round(COR_DELAYS[index], mode[0], last ? !mode[0] : mode[0]);
    end
  end
  random_traffic(200, 20);
  model_close(60000);
endtask

// ============================================================================
// Header Log of prefixed TLPs
// ============================================================================
localparam logic [15:0] PORT_BYTES_RX = 16'h0048;

// Counters that a discarded prefixed TLP may move: those of the internal
// function, the drops of every port, and TLP_RX and BYTES_RX of its port last
function automatic void discard_counters(input int port, output logic [15:0] addresses[$]);
  addresses.delete();
  for (logic [15:0] address = AXI_COUNTER_FIRST; address <= AXI_COUNTER_LAST; address += 4) begin
    addresses.push_back(address);
  end
  for (int other = 0; other < NUM_PORTS; other++) begin
    addresses.push_back(port_reg(other, PORT_POSTED_DROP));
    addresses.push_back(port_reg(other, PORT_CPL_DROP));
  end
  addresses.push_back(port_reg(port, PORT_TLP_RX));
  addresses.push_back(port_reg(port, PORT_BYTES_RX));
endfunction

// One TLP with prefixes, sent alone. It must be logged at the bridge of its
// port as a Malformed TLP and nothing else, with the first four DWs received
// in the Header Log, counted only as received, and its credits returned.
task automatic prefix_case(input int port, input dw_q_t header, input dw_q_t data,
                           input tlp_class_e cls, input int tc, input string label);
  /*verilator no_inline_task*/
  logic [15:0] addresses[$];
  logic [31:0] start_values[$];
  logic [31:0] value;
  int          first;
  int          rise;

  discard_counters(port, addresses);
  foreach (addresses[index]) begin
    axi_read(addresses[index], value);
    start_values.push_back(value);
  end
  first = model_env.egress_log[0].size();
  partners[port].send(tlp_raw(header, data));
  settle_errors();

  // Malformed TLP at the bridge of the port and no other error anywhere
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    axi_read(cfg_window(bridge, CFG_AER_UNC_STS), value);
    if (value != ((bridge == port) ? 32'h0004_0000 : 32'h0)) begin
      tb_error($sformatf("%s: bridge %0d uncorrectable status %08h", label, bridge, value));
    end
    axi_read(cfg_window(bridge, CFG_AER_COR_STS), value);
    if (value != 32'h0) begin
      tb_error($sformatf("%s: bridge %0d correctable status %08h", label, bridge, value));
    end
  end
  axi_read(cfg_window(port, CFG_AER_POINTER), value);
  if (value != 32'd18) tb_error($sformatf("%s: First Error Pointer register %08h", label, value));
  for (int index = 0; index < 4; index++) begin
    axi_read(cfg_window(port, CFG_AER_HEADER + 4 * index), value);
    if (value != header[index]) begin
      tb_error($sformatf("%s: Header Log DW %0d %08h, expected %08h", label, index, value,
                         header[index]));
    end
  end
  check_err_regs(port);
  check_err_messages(first, port, 0, 0, 0, 1, 1, label);

  // Received and discarded, with no drop counted
  foreach (addresses[index]) begin
    rise = 0;
    if (index == addresses.size() - 2) rise = 1;
    if (index == addresses.size() - 1) rise = 4 * (header.size() + data.size());
    check_counter(addresses[index], start_values[index], rise,
                  $sformatf("%s: counter %04h", label, addresses[index]));
  end

  clear_err_status(port);
  check_err_regs(port);
  check_class_flows(cls, tc, label, port);
endtask

// The prefix DW 90000000 ahead of a write with a 3-DW header at port 0, then
// the same at port 4 and with other TLPs behind one prefix or two
task automatic test_hdr_log_prefix();
  dw_q_t header;
  dw_q_t data;

  discard_watch = 1'b1;
  bring_up(8'b0000_0101);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port <= 4; port += 4) begin
    set_reporting(port, 4'b1111, 1'b1);
    offered_from_init(port);
    check_offered_again("bring-up", port);
  end

  // Memory write with a 3-DW header, at port 0 and at port 4
  header = '{32'h9000_0000, 32'h4000_0002, 32'h0000_C7FF, 32'h8200_0200};
  data   = '{32'hD0D0_0001, 32'hD0D0_0002};
  prefix_case(0, header, data, CLASS_P, 0, "prefixed write at port 0");
  prefix_case(4, header, data, CLASS_P, 0, "prefixed write at port 4");

  // Memory write with a 4-DW header
  header = '{32'h9000_0000, 32'h6000_0001, 32'h0000_C80F, 32'h0000_0011, 32'h0000_0100};
  data   = '{32'hD0D0_0003};
  prefix_case(0, header, data, CLASS_P, 0, "prefixed 4-DW write");

  // Memory read
  header = '{32'h9000_0000, 32'h0000_0001, 32'h0000_C90F, 32'h8200_0400};
  data.delete();
  prefix_case(0, header, data, CLASS_NP, 0, "prefixed read");

  // Vendor_Defined Type 1 message, local
  header = '{32'h9000_0000, 32'h3400_0000, 32'h0000_CA7F, 32'h0000_1AF4, 32'h0000_0000};
  prefix_case(0, header, data, CLASS_P, 0, "prefixed message");

  // Completion with one DW
  header = '{32'h9000_0000, 32'h4A00_0001, 32'h0000_0004, 32'h0300_CB00};
  data   = '{32'hD0D0_0004};
  prefix_case(0, header, data, CLASS_CPL, 0, "prefixed completion");

  // Two prefixes
  header = '{32'h8E00_1234, 32'h9000_0000, 32'h4000_0002, 32'h0000_CCFF, 32'h8200_0500};
  data   = '{32'hD0D0_0005, 32'hD0D0_0006};
  prefix_case(0, header, data, CLASS_P, 0, "two prefixes");

  // TD set, with the digest after the payload
  header = '{32'h9000_0000, 32'h4000_8002, 32'h0000_CDFF, 32'h8200_0600};
  data   = '{32'hD0D0_0007, 32'hD0D0_0008, 32'hD16E_57ED};
  prefix_case(0, header, data, CLASS_P, 0, "prefixed write with a digest");

  // Length 5 with two DWs of payload
  header = '{32'h9000_0000, 32'h4000_0005, 32'h0000_CEFF, 32'h8200_0700};
  data   = '{32'hD0D0_0009, 32'hD0D0_000A};
  prefix_case(0, header, data, CLASS_P, 0, "prefixed write of a wrong Length");

  // TC7, which is on VC1
  header = '{32'h9000_0000, 32'h4070_0002, 32'h0000_CFFF, 32'h8200_0800};
  data   = '{32'hD0D0_000B, 32'hD0D0_000C};
  prefix_case(0, header, data, CLASS_P, 7, "prefixed write on TC7");

  model_close(60000);
  discard_watch = 1'b0;
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_err_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "malformed":         `GSW_TEST(test_malformed())
    "aer_classes":       `GSW_TEST(test_aer_classes())
    "aer_back_to_back":  `GSW_TEST(test_aer_back_to_back())
    "err_messages":      `GSW_TEST(test_err_messages())
    "dpc_contain":       `GSW_TEST(test_dpc_contain())
    "random_mix_err":    `GSW_TEST(test_random_mix_err())
    "aer_axi_writes":    `GSW_TEST(test_aer_axi_writes())
    "dpc_own_error_msg": `GSW_TEST(test_dpc_own_error_msg())
    "err_fwd_full":      `GSW_TEST(test_err_fwd_full())
    "dpc_release_wait":  `GSW_TEST(test_dpc_release_wait())
    "empty_port_stream": `GSW_TEST(test_empty_port_stream())
    "err_serr_both":     `GSW_TEST(test_err_serr_both())
    "err_cor_upstream_down": `GSW_TEST(test_err_cor_upstream_down())
    "hdr_log_prefix":    `GSW_TEST(test_hdr_log_prefix())
    default:             found = 1'b0;
  endcase
endtask

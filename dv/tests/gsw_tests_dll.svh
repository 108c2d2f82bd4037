// ============================================================================
// gsw_tests_dll.svh : top-level tests of the data link layer and replay
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Link errors
// ============================================================================
task automatic test_lcrc_replay();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_bad_lcrc       = 3;
    phys[port].tx_bad_lcrc       = 3;
    phys[port].rx_lcrc_per_mille = 10;
    phys[port].tx_lcrc_per_mille = 10;
    phys[port].rx_bad_dllp       = 4;
    phys[port].tx_bad_dllp       = 4;
    phys[port].rx_nullify        = 2;
  end
  random_traffic(1200, 25);

  // A bad write followed at once by a read from the same drive
  phys[4].rx_bad_lcrc = 1;
  partners[4].send(make_write(4, 0, 16));
  partners[4].send(make_read(4, 0, 4));
  for (int port = 0; port < NUM_PORTS; port++) begin
    phys[port].rx_lcrc_per_mille = 0;
    phys[port].tx_lcrc_per_mille = 0;
  end
  check_port_counters(100000);
  model_close(100000);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (phys[port].injected_rx_lcrc == 0 || phys[port].injected_tx_lcrc == 0) begin
      tb_error($sformatf("port %0d: no LCRC error injected (rx %0d, tx %0d)", port,
                         phys[port].injected_rx_lcrc, phys[port].injected_tx_lcrc));
    end
  end
endtask

// ============================================================================
// Late Acks
// ============================================================================
// The permutation load with every partner acknowledging 1 us late
task automatic test_replay_window();
  real worst;
  int  worst_port;
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].ack_latency = 450;
  end
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx   = 1'b0;
  model_env.keep_egress = 1'b0;
  permutation_load(3000);
  model_env.clear_figures();
  model_env.measuring = 1'b1;
  permutation_load(10000);
  model_env.measuring = 1'b0;
  worst = worst_utilisation(worst_port);
  $display("FIGURE: throughput with a 1 us Ack delay %.2f%% of offered beats (worst port %0d, target 97%%)",
           worst * 100.0, worst_port);
  if (worst < 0.97) begin
    tb_error($sformatf("port %0d carried TLP bytes on %.2f%% of offered beats with late Acks",
                       worst_port, worst * 100.0));
  end
  model_close(60000);
endtask

// ============================================================================
// Replay on the timer while the partner holds its Nak
// ============================================================================
// One write from port 0 to port 5 with its first transmissions on port 5 corrupted.
// After the second bad copy the partner sends no further Nak, so only the replay
// timer recovers the TLP.
task automatic replay_nak_held_case(input int corruptions);
  logic [31:0]     nak_rx_start;
  logic [31:0]     replay_start;
  logic [31:0]     nak_rx_now;
  logic [31:0]     replay_now;
  logic [31:0]     cor_status;
  longint unsigned naks_start;
  longint unsigned bad_start;
  int              received_start;
  int              timer_start;
  int              nak_replays_start;
  bit              timeout_expected;

  timeout_expected = corruptions > 1;
  clear_err_status(5);
  axi_read(port_reg(5, PORT_NAK_RX), nak_rx_start);
  axi_read(port_reg(5, PORT_REPLAY), replay_start);
  naks_start        = partners[5].naks_sent;
  bad_start         = partners[5].rx_bad_lcrc;
  received_start    = partners[5].rx_q.size();
  timer_start       = model_env.timer_replays[5];
  nak_replays_start = model_env.nak_replays[5];

  for (int copy = 0; copy < corruptions; copy++) begin
    phys[5].tx_lcrc_pick.push_back(phys[5].tx_tlps + longint'(copy));
  end
  partners[0].send(make_write(0, 5, 8));
  model_close();
  settle_errors();

  // Link behaviour
  if (partners[5].naks_sent - naks_start != 1) begin
    tb_error($sformatf("%0d corruptions: partner sent %0d Naks, expected 1", corruptions,
                       partners[5].naks_sent - naks_start));
  end
  if (partners[5].rx_bad_lcrc - bad_start != longint'(corruptions)) begin
    tb_error($sformatf("%0d corruptions: partner saw %0d bad TLPs", corruptions,
                       partners[5].rx_bad_lcrc - bad_start));
  end
  if (partners[5].rx_q.size() - received_start != 1) begin
    tb_error($sformatf("%0d corruptions: write delivered %0d times", corruptions,
                       partners[5].rx_q.size() - received_start));
  end
  if (model_env.nak_replays[5] - nak_replays_start != 1 ||
      model_env.timer_replays[5] - timer_start != corruptions - 1) begin
    tb_error($sformatf("%0d corruptions: %0d replays on a Nak and %0d on the timer", corruptions,
                       model_env.nak_replays[5] - nak_replays_start,
                       model_env.timer_replays[5] - timer_start));
  end

  // Counters and AER status
  axi_read(port_reg(5, PORT_NAK_RX), nak_rx_now);
  axi_read(port_reg(5, PORT_REPLAY), replay_now);
  if (nak_rx_now - nak_rx_start != 1) begin
    tb_error($sformatf("%0d corruptions: NAK_RX rose by %0d, expected 1", corruptions,
                       nak_rx_now - nak_rx_start));
  end
  if (replay_now - replay_start != 32'(corruptions)) begin
    tb_error($sformatf("%0d corruptions: REPLAY rose by %0d, expected %0d", corruptions,
                       replay_now - replay_start, corruptions));
  end
  axi_read(cfg_window(5, CFG_AER_COR_STS), cor_status);
  if (cor_status[gsw_model_pkg::COR_REPLAY_TIMEOUT] != timeout_expected) begin
    tb_error($sformatf("%0d corruptions: Correctable Error Status %08h", corruptions,
                       cor_status));
  end
  check_err_regs(5);
endtask

task automatic test_replay_timeout_nak_held();
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b1);
  replay_nak_held_case(2);
  replay_nak_held_case(1);
  check_port_counters();
endtask

// ============================================================================
// Receive framing violations
// ============================================================================
// A DLLP slot marked on the lanes of a TLP from port 2, and a TLP from port 4
// that starts inside an open one, with a second TLP right behind it. Each sets
// Receiver Error at its bridge and the second is a Bad TLP. The TLP from port 2
// is delivered intact, and those from port 4 once the partner sends them again.
task automatic check_receiver_error(input int bridge);
  logic [31:0] value;
  axi_read(cfg_window(bridge, CFG_AER_COR_STS), value);
  if (!value[0]) tb_error($sformatf("bridge %0d: Receiver Error not set (%08h)", bridge, value));
  check_err_regs(bridge);
endtask

task automatic test_rx_framing();
  logic [31:0]     value;
  longint unsigned naks_before;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  phys[2].rx_clash = 1;
  partners[2].send(make_write(2, 0, 64));
  settle_errors();
  check_receiver_error(2);

  // The TLP started inside the nested one is ignored, so the one right behind
  // it is later than NEXT_RCV_SEQ and is a Bad TLP. The partner sends both
  // again after the Nak.
  naks_before       = partners[4].naks_rcvd;
  phys[4].rx_nested = 1;
  wait_cycles(20);
  partners[4].send(make_write(4, 0, 32));
  partners[4].send(make_write(4, 0, 16));
  settle_errors();
  check_receiver_error(4);
  axi_read(cfg_window(4, CFG_AER_COR_STS), value);
  if (!value[6]) tb_error($sformatf("bridge 4: Bad TLP not set (%08h)", value));
  if (phys[2].injected_rx_clash != 1 || phys[4].injected_rx_nested != 1) begin
    tb_error($sformatf("%0d slot clashes and %0d nested starts injected, expected one each",
                       phys[2].injected_rx_clash, phys[4].injected_rx_nested));
  end
  if (partners[4].naks_rcvd == naks_before) tb_error("port 4: no Nak for the sequence gap");
  check_port_counters();
  model_close();
endtask

// ============================================================================
// Counters and COUNTER_CLEAR
// ============================================================================
localparam logic [15:0] AXI_ACKNAK_LIMIT = 16'h0010;

// ============================================================================
// Data link timer limits
// ============================================================================
// Ack DLLPs sent on one port and the end of the last TLP received there
int     timer_port = -1;
longint timer_rx_end;
longint timer_ack;

always @(posedge clk) begin
  if (timer_port >= 0 && rst_n === 1'b1) begin
    if (phy_rx[timer_port].valid && phy_rx[timer_port].tlp_end) begin
      timer_rx_end = longint'(cycle);
      timer_ack    = -1;
    end
    if (phy_tx[timer_port].valid && phy_tx_ready[timer_port] && timer_ack < 0) begin
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (phy_tx[timer_port].dllp_valid[slot] &&
            phy_tx[timer_port].data[2*slot][31:24] == 8'h00) begin
          timer_ack = longint'(cycle);
        end
      end
    end
  end
end

// Cycles from one TLP received on port 3 to the switch's Ack, under a latency limit
task automatic ack_delay(input int unsigned limit, output longint delay);
  axi_write(AXI_ACKNAK_LIMIT, 32'(limit));
  settle(20000);
  timer_port = 3;
  timer_ack  = 0;
  partners[3].send(make_write(3, 4, 4));
  repeat (limit + 2000) begin
    @(posedge clk);
    if (timer_ack > 0) break;
  end
  delay      = (timer_ack > 0) ? timer_ack - timer_rx_end : -1;
  timer_port = -1;
endtask

// Replays of one unacknowledged TLP to port 4 within 1,000 cycles
task automatic replays_within(input int unsigned limit, output logic [31:0] replays);
  axi_write(AXI_REPLAY_LIMIT, 32'(limit));
  settle(20000);
  axi_write(AXI_COUNTER_CLEAR, 32'h0000_0001);
  partners[4].mute_acks = 1'b1;
  partners[3].send(make_write(3, 4, 4));
  wait_cycles(1000);
  axi_read(port_register(4, PORT_REPLAY), replays);
  partners[4].mute_acks = 1'b0;
  settle(20000);
endtask

task automatic test_dll_limits();
  longint      short_delay;
  longint      long_delay;
  logic [31:0] short_replays;
  logic [31:0] long_replays;

  bring_up();
  keep_received(1'b0);

  // Byte strobes, and bits 31:16 read as zero
  axi_write(AXI_ACKNAK_LIMIT, 32'hFFFF_0123, 4'b0011);
  axi_write(AXI_ACKNAK_LIMIT, 32'hFFFF_45FF, 4'b0010);
  expect_register(AXI_ACKNAK_LIMIT, 32'h0000_4523, "ACKNAK_LIMIT");
  axi_write(AXI_REPLAY_LIMIT, 32'hABCD_02EE, 4'b1110);
  expect_register(AXI_REPLAY_LIMIT, 32'h0000_022C, "REPLAY_LIMIT");
  axi_write(AXI_UPDATEFC_LIMIT, 32'h1234_00FA, 4'b1101);
  expect_register(AXI_UPDATEFC_LIMIT, 32'h0000_00FA, "UPDATEFC_LIMIT");
  axi_write(AXI_ACKNAK_LIMIT, 32'h0000_0064);
  axi_write(AXI_REPLAY_LIMIT, 32'h0000_012C);
  axi_write(AXI_UPDATEFC_LIMIT, 32'h0000_00C8);

  // The Ack waits about as much longer as the limit is raised
  ack_delay(30, short_delay);
  ack_delay(400, long_delay);
  $display("NOTE  Ack after %0d cycles with limit 30, %0d with limit 400", short_delay,
           long_delay);
  if (short_delay < 0 || long_delay < 0 || short_delay > 150 ||
      long_delay - short_delay < 300 || long_delay - short_delay > 450) begin
    tb_error($sformatf("Ack delays %0d and %0d do not follow ACKNAK_LIMIT 30 and 400",
                       short_delay, long_delay));
  end
  axi_write(AXI_ACKNAK_LIMIT, 32'h0000_0064);

  // The replay timer of an unacknowledged TLP follows REPLAY_LIMIT
  replays_within(150, short_replays);
  replays_within(900, long_replays);
  $display("NOTE  %0d replays with limit 150, %0d with limit 900", short_replays, long_replays);
  if (short_replays < 3 || long_replays > 1) begin
    tb_error($sformatf("%0d and %0d replays do not follow REPLAY_LIMIT 150 and 900",
                       short_replays, long_replays));
  end
  axi_write(AXI_REPLAY_LIMIT, 32'h0000_012C);

  random_traffic(200, 0);
  check_port_counters();
  model_close();
endtask

// ============================================================================
// Link CRCs of the Base Specification
// ============================================================================
// The worked examples of the interface specification: the MWr with sequence
// number 0 from port 0 to port 1, and the InitFC1 for P on VC0 of port 0
localparam bit [31:0] EXAMPLE_ADDRESS = 32'h1000_0000;
localparam bit [31:0] EXAMPLE_LCRC    = 32'h4CCF_BC5C;
localparam bit [31:0] EXAMPLE_INITFC1 = 32'h4010_0200;
localparam bit [31:0] EXAMPLE_CRC_DW  = 32'h0000_840D;
localparam int        EXAMPLE_TARGET  = 1;

// First TLP frame into port 0 (side 0) and out of the target port (side 1),
// and the InitFC1 for P on VC0 sent by port 0
bit        crc_watch;
dw_q_t     crc_open[2];
dw_q_t     crc_frame[2];
int        initfc1_count;
int        initfc1_wrong;
bit [31:0] initfc1_body;
bit [31:0] initfc1_crc_dw;

always @(negedge clk) begin
  phy_beat_t beat[2];
  int        last;
  if (crc_watch && rst_n === 1'b1) begin
    beat[0] = phy_rx[0];
    beat[1] = phy_tx_ready[EXAMPLE_TARGET] ? phy_tx[EXAMPLE_TARGET] : '0;
    for (int side = 0; side < 2; side++) begin
      if (beat[side].valid && crc_frame[side].size() == 0 &&
          (beat[side].tlp_start || crc_open[side].size() != 0)) begin
        if (beat[side].tlp_start) crc_open[side].delete();
        last = beat[side].tlp_end ? int'(beat[side].end_lane) : LANES - 1;
        for (int lane = 0; lane <= last; lane++) crc_open[side].push_back(beat[side].data[lane]);
        if (beat[side].tlp_end) crc_frame[side] = crc_open[side];
      end
    end

    if (phy_tx[0].valid && phy_tx_ready[0]) begin
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (phy_tx[0].dllp_valid[slot] && phy_tx[0].data[2*slot][31:24] == 8'h40) begin
          initfc1_count++;
          if (initfc1_count == 1) begin
            initfc1_body   = phy_tx[0].data[2*slot];
            initfc1_crc_dw = phy_tx[0].data[2*slot+1];
          end
          if (phy_tx[0].data[2*slot+1] != {16'h0000, dllp_crc16(phy_tx[0].data[2*slot])} ||
              phy_tx[0].data[2*slot] != EXAMPLE_INITFC1 ||
              phy_tx[0].data[2*slot+1] != EXAMPLE_CRC_DW) begin
            initfc1_wrong++;
          end
        end
      end
    end
  end
end

function automatic void check_example_frame(input string where, input dw_q_t frame);
  dw_q_t expected = {32'h0000_0000, 32'h4000_0001, 32'h0000_000F, EXAMPLE_ADDRESS,
                      32'h1234_5678, EXAMPLE_LCRC};
  if (frame.size() != expected.size()) begin
    tb_error($sformatf("%s: first TLP frame of %0d DWs, expected the example's %0d", where,
                       frame.size(), expected.size()));
    return;
  end
  foreach (expected[index]) begin
    if (frame[index] != expected[index]) begin
      tb_error($sformatf("%s: DW %0d of the first TLP frame is %08h, expected %08h", where,
                         index, frame[index], expected[index]));
    end
  end
endfunction

// The MWr is the first TLP from port 0, so the windows are set through the
// management interface rather than by configuration requests
task automatic test_link_crc_standard();
  gsw_tlp      write;
  gsw_tlp      received;
  logic [31:0] cor_status;
  string       diff;
  bit          ok;

  crc_watch = 1'b1;
  model_start();
  wait_links_active('1, 20000, ok);

  // Upstream and target windows over the example address
  err_cfg_write(0, CFG_MEM_RANGE, mem_range(EXAMPLE_ADDRESS, WINDOW_SIZE), 4'hF);
  err_cfg_write(0, CFG_COMMAND, 32'h0000_0006, 4'b0001);
  err_cfg_write(EXAMPLE_TARGET, CFG_MEM_RANGE, mem_range(EXAMPLE_ADDRESS, WINDOW_SIZE), 4'hF);
  err_cfg_write(EXAMPLE_TARGET, CFG_COMMAND, 32'h0000_0006, 4'b0001);

  // The MWr with sequence number 0
  if (partners[0].next_tx_seq != 0) begin
    tb_error($sformatf("port 0 partner at sequence number %0d before the example",
                       partners[0].next_tx_seq));
  end
  write = tlp_raw({32'h4000_0001, 32'h0000_000F, EXAMPLE_ADDRESS}, {32'h1234_5678});
  partners[0].send(write);
  wait_rx(EXAMPLE_TARGET, 4000, received);
  if (received == null) begin
    tb_error($sformatf("example MWr not delivered to port %0d", EXAMPLE_TARGET));
  end else if (!write.compare(received, diff)) begin
    tb_error($sformatf("example MWr at port %0d: %s", EXAMPLE_TARGET, diff));
  end
  model_close();
  settle_errors();
  crc_watch = 1'b0;

  // Frames on the wire in and out
  check_example_frame("port 0 receive", crc_frame[0]);
  check_example_frame($sformatf("port %0d transmit", EXAMPLE_TARGET), crc_frame[1]);

  // Accepted without Nak or Bad TLP
  if (partners[0].naks_rcvd != 0 || partners[0].tx_replayed != 0) begin
    tb_error($sformatf("port 0: %0d Naks and %0d replayed TLPs for the example MWr",
                       partners[0].naks_rcvd, partners[0].tx_replayed));
  end
  axi_read(cfg_window(0, CFG_AER_COR_STS), cor_status);
  if (cor_status[gsw_model_pkg::COR_BAD_TLP] || cor_status[gsw_model_pkg::COR_BAD_DLLP]) begin
    tb_error($sformatf("bridge 0: Bad TLP or Bad DLLP logged (%08h)", cor_status));
  end
  check_err_regs(0);

  // The switch's InitFC1 for P on VC0
  $display("NOTE  port 0 sent %0d InitFC1 for P on VC0, the first %08h with CRC lane %08h",
           initfc1_count, initfc1_body, initfc1_crc_dw);
  if (initfc1_count == 0) begin
    tb_error("port 0 sent no InitFC1 for P on VC0");
  end else if (initfc1_wrong != 0) begin
    tb_error($sformatf("port 0: %0d of %0d InitFC1 for P on VC0 differ from %08h with CRC lane %08h",
                       initfc1_wrong, initfc1_count, EXAMPLE_INITFC1, EXAMPLE_CRC_DW));
  end
endtask

// ============================================================================
// TLP closed by a hold
// ============================================================================
// Port 0 streams 512-byte writes to port 5, whose PHY takes one beat in five
// and keeps LinkUp high for a while after link_disable_o rises. Link Disable
// or containment of bridge 5 lands a chosen number of cycles into a TLP, which
// the switch must close with nullify set and the LCRC register over the DWs
// the PHY took. The partner and the link checker both check that LCRC.
localparam int HOLD_PORT     = 5;
localparam int HOLD_LAG      = 600;
localparam int HOLD_WRITES   = 6;
localparam int HOLD_DELAYS[5] = '{0, 9, 23, 41, 50};

task automatic hold_round(input bit contain, input int delay);
  localparam int          CFG_LINK_CONTROL = 'h50;
  localparam logic [31:0] LINK_DISABLE     = 32'h0000_0010;
  longint unsigned nullified_start;
  longint unsigned bad_start;
  bit              ok;

  nullified_start = partners[HOLD_PORT].rx_nullified;
  bad_start       = partners[HOLD_PORT].rx_bad_lcrc;
  if (contain) set_dpc(HOLD_PORT, 2'b01, 1'b0);
  for (int index = 0; index < HOLD_WRITES; index++) begin
    partners[0].send(make_write(0, HOLD_PORT, 128));
  end

  // Hold a chosen number of cycles after the start of a TLP on the wire
  wait_cycles(200);
  while (model_env.tx_in_tlp[HOLD_PORT]) @(posedge clk);
  wait_until_tx_busy(HOLD_PORT, 5000);
  wait_cycles(delay);
  if (contain) send_next(HOLD_PORT, bad_length_write(HOLD_PORT, 0));
  else err_cfg_write(HOLD_PORT, CFG_LINK_CONTROL, LINK_DISABLE, 4'b0001);
  repeat (2000) begin
    if (link_disable[HOLD_PORT] === 1'b1) break;
    @(posedge clk);
  end
  if (link_disable[HOLD_PORT] !== 1'b1) tb_error($sformatf("port %0d not held", HOLD_PORT));
  while (phys[HOLD_PORT].link_up) @(posedge clk);

  $display("NOTE  %s after %0d cycles: %0d nullified TLPs at the partner",
           contain ? "containment" : "Link Disable", delay,
           partners[HOLD_PORT].rx_nullified - nullified_start);
  if (partners[HOLD_PORT].rx_nullified == nullified_start) begin
    tb_error($sformatf("%s after %0d cycles closed no TLP on the wire",
                       contain ? "containment" : "Link Disable", delay));
  end
  if (partners[HOLD_PORT].rx_bad_lcrc != bad_start) begin
    tb_error($sformatf("%s after %0d cycles: %0d TLPs with a bad LCRC",
                       contain ? "containment" : "Link Disable", delay,
                       partners[HOLD_PORT].rx_bad_lcrc - bad_start));
  end

  // Release and relink
  if (contain) release_dpc(HOLD_PORT);
  else err_cfg_write(HOLD_PORT, CFG_LINK_CONTROL, 32'h0, 4'b0001);
  wait_links_active('1, 20000, ok);
  settle_errors();
endtask

task automatic test_hold_nullify_lcrc();
  bring_up();
  keep_received(1'b0);
  phys[HOLD_PORT].rate_num    = phys[HOLD_PORT].rate_den / 5;
  phys[HOLD_PORT].disable_lag = HOLD_LAG;
  for (int cause = 0; cause < 2; cause++) begin
    foreach (HOLD_DELAYS[index]) hold_round(cause[0], HOLD_DELAYS[index]);
  end
  phys[HOLD_PORT].set_rate(1'b0);
  random_traffic(200, 20);
  check_port_counters(60000);
  model_close(60000);
endtask

// ============================================================================
// Receive counters of accepted TLPs
// ============================================================================
// Writes from the partner of port 3 to port 0, one round at a time with
// nothing else in flight. Every counter of port 3 is read before and after a
// round. Only the copy that the receive data link layer accepts may count, in
// TLP_RX and in BYTES_RX, with its header, payload and digest bytes.
localparam int          ACCEPT_PORT        = 3;
localparam int unsigned ACCEPT_REPLAY_WAIT = 20000;

// Port counters by index from offset 0x40, with 0x5C unmapped
localparam int          ACCEPT_COUNTERS    = 17;
localparam int          INDEX_TLP_RX       = 0;
localparam int          INDEX_BYTES_RX     = 2;
localparam int          INDEX_NAK_TX       = 5;

typedef enum int {
  ACCEPT_BAD_LCRC,
  ACCEPT_NULLIFIED,
  ACCEPT_DUPLICATE
} accept_case_e;

function automatic string port_counter_name(input int index);
  case (index)
    0:       return "TLP_RX";
    1:       return "TLP_TX";
    2:       return "BYTES_RX";
    3:       return "BYTES_TX";
    4:       return "NAK_RX";
    5:       return "NAK_TX";
    6:       return "REPLAY";
    8:       return "STALL_PH";
    9:       return "STALL_PD";
    10:      return "STALL_NPH";
    11:      return "STALL_NPD";
    12:      return "STALL_CPLH";
    13:      return "STALL_CPLD";
    14:      return "POSTED_DROP";
    15:      return "CPL_DROP";
    16:      return "WRITE_WAIT";
    default: return "";
  endcase
endfunction

task automatic read_port_counters(input int port, output logic [31:0] values[ACCEPT_COUNTERS]);
  /*verilator no_inline_task*/
  for (int index = 0; index < ACCEPT_COUNTERS; index++) begin
    values[index] = '0;
    if (port_counter_name(index) != "") begin
      axi_read(port_reg(port, PORT_COUNTER_FIRST + 16'(4 * index)), values[index]);
    end
  end
endtask

// TLP bytes as the byte counters count them
function automatic int counted_bytes(input gsw_tlp tlp);
  return 4 * (tlp.hdr.size() + tlp.payload.size() + (tlp.td() ? 1 : 0));
endfunction

// A memory write of a given size from the partner of port 3 to port 0
function automatic gsw_tlp accept_write(input int bytes, input bit wide = 1'b0,
                                        input bit digest = 1'b0);
  gsw_tlp tlp;
  tlp = make_write(ACCEPT_PORT, 0, bytes / 4 - (wide ? 4 : 3) - (digest ? 1 : 0), 0, wide);
  if (digest) begin
    tlp.hdr[0][15] = 1'b1;
    tlp.digest     = 32'hEC30_0000 + 32'(bytes);
  end
  return tlp;
endfunction

task automatic accept_round(input accept_case_e kind, input gsw_tlp writes[$]);
  /*verilator no_inline_task*/
  logic [31:0]     start_values[ACCEPT_COUNTERS];
  logic [31:0]     end_values[ACCEPT_COUNTERS];
  int              rise[ACCEPT_COUNTERS];
  int              expected[ACCEPT_COUNTERS];
  longint unsigned naks_start;
  longint unsigned replayed_start;
  longint unsigned nullified_start;
  longint unsigned replays_start;
  int              delivered_start;
  int              naks;
  int              replayed;
  int              nullified;
  int              delivered;
  int              bytes;
  int              waited;
  string           label;
  string           diff;
  gsw_tlp          received;

  bytes = 0;
  foreach (writes[index]) bytes += counted_bytes(writes[index]);
  case (kind)
    ACCEPT_BAD_LCRC:  label = $sformatf("bad LCRC, %0d-byte write", bytes);
    ACCEPT_NULLIFIED: label = $sformatf("nullified, %0d-byte write", bytes);
    default:          label = $sformatf("duplicates, %0d writes, %0d bytes", writes.size(), bytes);
  endcase

  // Counters and partner figures at rest
  settle(20000);
  wait_cycles(20);
  partners[0].rx_q.delete();
  read_port_counters(ACCEPT_PORT, start_values);
  naks_start      = partners[ACCEPT_PORT].naks_rcvd;
  replayed_start  = partners[ACCEPT_PORT].tx_replayed;
  nullified_start = partners[ACCEPT_PORT].tx_nullified;
  replays_start   = partners[ACCEPT_PORT].replays;
  delivered_start = model_env.sb.delivered[0];

  // Stimulus
  case (kind)
    ACCEPT_BAD_LCRC:  writes[0].tx_bad_lcrc = 1'b1;
    ACCEPT_NULLIFIED: writes[0].tx_nullify = 1'b1;
    default:          partners[ACCEPT_PORT].drop_acks = 1'b1;
  endcase
  foreach (writes[index]) partners[ACCEPT_PORT].send(writes[index]);

  // The partner ignores the Acks of the first copies, so its replay timer
  // sends them all again. The Acks of the duplicates are taken.
  if (kind == ACCEPT_DUPLICATE) begin
    waited = 0;
    while (partners[ACCEPT_PORT].replays == replays_start && waited < ACCEPT_REPLAY_WAIT) begin
      @(posedge clk);
      waited++;
    end
    partners[ACCEPT_PORT].drop_acks = 1'b0;
    if (partners[ACCEPT_PORT].replays == replays_start) begin
      tb_error($sformatf("%s: partner started no replay", label));
    end
  end
  settle_errors();
  read_port_counters(ACCEPT_PORT, end_values);

  // Rises against registers 4.3
  foreach (expected[index]) begin
    expected[index] = 0;
    rise[index]     = int'(end_values[index] - start_values[index]);
  end
  expected[INDEX_TLP_RX]   = writes.size();
  expected[INDEX_BYTES_RX] = bytes;
  expected[INDEX_NAK_TX]   = (kind == ACCEPT_BAD_LCRC) ? writes.size() : 0;
  $display("NOTE  %s: TLP_RX +%0d BYTES_RX +%0d NAK_TX +%0d, expected +%0d, +%0d and +%0d",
           label, rise[INDEX_TLP_RX], rise[INDEX_BYTES_RX], rise[INDEX_NAK_TX],
           expected[INDEX_TLP_RX], expected[INDEX_BYTES_RX], expected[INDEX_NAK_TX]);
  for (int index = 0; index < ACCEPT_COUNTERS; index++) begin
    if (port_counter_name(index) != "" && rise[index] != expected[index]) begin
      tb_error($sformatf("%s: %s of port %0d rose by %0d, expected %0d", label,
                         port_counter_name(index), ACCEPT_PORT, rise[index], expected[index]));
    end
  end

  // The link carried the copies that the case asks for
  naks      = int'(partners[ACCEPT_PORT].naks_rcvd - naks_start);
  replayed  = int'(partners[ACCEPT_PORT].tx_replayed - replayed_start);
  nullified = int'(partners[ACCEPT_PORT].tx_nullified - nullified_start);
  if (naks != expected[INDEX_NAK_TX] ||
      nullified != ((kind == ACCEPT_NULLIFIED) ? writes.size() : 0) ||
      replayed != ((kind == ACCEPT_NULLIFIED) ? 0 : writes.size())) begin
    tb_error($sformatf("%s: partner received %0d Naks, replayed %0d and nullified %0d copies",
                       label, naks, replayed, nullified));
  end

  // Each write leaves port 0 once, as sent
  delivered = model_env.sb.delivered[0] - delivered_start;
  if (delivered != writes.size() || partners[0].rx_q.size() != writes.size()) begin
    tb_error($sformatf("%s: %0d TLPs predicted and %0d received at port 0, expected %0d", label,
                       delivered, partners[0].rx_q.size(), writes.size()));
  end
  foreach (writes[index]) begin
    if (!partners[0].pop_rx(received)) break;
    if (!writes[index].compare(received, diff)) begin
      tb_error($sformatf("%s: write %0d at port 0: %s", label, index, diff));
    end
  end
endtask

task automatic accept_single(input accept_case_e kind, input int bytes);
  /*verilator no_inline_task*/
  gsw_tlp writes[$];
  writes.push_back(accept_write(bytes));
  accept_round(kind, writes);
endtask

task automatic test_bytes_rx_accepted();
  gsw_tlp writes[$];

  bring_up();
  keep_received(1'b0);
  clear_err_status(ACCEPT_PORT);

  // A bad LCRC, the Nak and the replay
  accept_single(ACCEPT_BAD_LCRC, 68);
  accept_single(ACCEPT_BAD_LCRC, 36);

  // A nullified copy and the TLP sent again
  accept_single(ACCEPT_NULLIFIED, 20);
  accept_single(ACCEPT_NULLIFIED, 136);

  // Duplicates after a replay, one with a 4-DW header and one with a digest
  writes.push_back(accept_write(16));
  writes.push_back(accept_write(48, 1'b1));
  writes.push_back(accept_write(80, 1'b0, 1'b1));
  accept_round(ACCEPT_DUPLICATE, writes);

  check_err_regs(ACCEPT_PORT);
  model_close();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_dll_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lcrc_replay":             `GSW_TEST(test_lcrc_replay())
    "replay_window":           `GSW_TEST(test_replay_window())
    "replay_timeout_nak_held": `GSW_TEST(test_replay_timeout_nak_held())
    "dll_limits":              `GSW_TEST(test_dll_limits())
    "rx_framing":              `GSW_TEST(test_rx_framing())
    "link_crc_standard":       `GSW_TEST(test_link_crc_standard())
    "hold_nullify_lcrc":       `GSW_TEST(test_hold_nullify_lcrc())
    "bytes_rx_accepted":       `GSW_TEST(test_bytes_rx_accepted())
    default:                   found = 1'b0;
  endcase
endtask

// ============================================================================
// gsw_tests_replay.svh : directed replay timer tests
// ============================================================================

localparam logic [15:0] PORT_NAK_RX = 16'h0050;
localparam logic [15:0] PORT_REPLAY = 16'h0058;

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
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_replay_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "replay_timeout_nak_held": test_replay_timeout_nak_held();
    default:                   found = 1'b0;
  endcase
endtask

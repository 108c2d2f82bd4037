// ============================================================================
// gsw_tests_mut.svh : directed tests for surviving planted faults
// ============================================================================

localparam int        CFG_VC0_STATUS  = 'h118;
localparam int        CFG_VC1_STATUS  = 'h124;
localparam bit [31:0] VC_PENDING      = 32'h0002_0000;

// Cycles from the partner seeing VC1 ready to the switch having sent its last InitFC2
localparam int unsigned VC_READY_GAP  = 200;

// ============================================================================
// VC negotiation pending
// ============================================================================
task automatic check_vc_pending(input int port, input int offset, input bit expected,
                                input string step);
  bit [31:0] value;
  host_cfg_read(port, offset, value);
  if (((value & VC_PENDING) != 0) != expected) begin
    tb_error($sformatf("%s: VC status %03h of bridge %0d reads %08h, pending expected %0b",
                       step, offset, port, value, expected));
  end
endtask

// Pending bits after bring-up, and after VC1 is enabled and initialized on two ports
task automatic test_vc_negotiation();
  bit                   ok;
  bit [NUM_PORTS-1:0]   vc1_ports;
  vc1_ports = 8'b0000_1001;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    check_vc_pending(port, CFG_VC0_STATUS, 1'b0, "VC0 initialized");
    check_vc_pending(port, CFG_VC1_STATUS, 1'b0, "VC1 disabled");
  end

  for (int port = 0; port < NUM_PORTS; port++) begin
    if (vc1_ports[port]) begin
      host_cfg_write(port, CFG_VC0_CTRL, {24'h0, ~VC1_TCS});
      host_cfg_write(port, CFG_VC1_CTRL, {1'b1, 23'h0, VC1_TCS});
      partners[port].vc1_tc_mask = VC1_TCS;
      partners[port].vc1_enable  = 1'b1;
    end
  end
  wait_links_active(vc1_ports, 20000, ok);
  wait_cycles(VC_READY_GAP);
  for (int port = 0; port < NUM_PORTS; port++) begin
    check_vc_pending(port, CFG_VC0_STATUS, 1'b0, "VC1 enabled");
    check_vc_pending(port, CFG_VC1_STATUS, 1'b0,
                     vc1_ports[port] ? "VC1 initialized" : "VC1 disabled");
  end

  // Traffic on VC1 between the two ports shows the channel is in use
  for (int count = 0; count < 8; count++) begin
    partners[0].send(make_write(0, 3, random_length(), 7));
    partners[3].send(make_write(3, 0, random_length(), 7));
  end
  model_close(100000);
endtask

// ============================================================================
// TC to VC mapping
// ============================================================================
// VC1 carries TC7 between ports 0 and 2, and every other TC stays on VC0
task automatic test_vc_tc_map();
  bit                 ok;
  bit [NUM_PORTS-1:0] vc1_ports;
  vc1_ports = 8'b0000_0101;

  bring_up(vc1_ports);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  wait_links_active(vc1_ports, 20000, ok);

  for (int round = 0; round < 4; round++) begin
    for (int tc = 0; tc < 8; tc++) begin
      partners[0].send(make_write(0, 2, random_length(), tc));
      partners[2].send(make_write(2, 0, random_length(), tc));
      partners[0].send(make_read(0, 2, random_length(), tc));
      partners[5].send(make_write(5, 2, random_length(), tc));
    end
    wait_cycles(500);
  end
  model_close(100000);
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
    default: ;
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
// ACS control
// ============================================================================
localparam int CFG_SEC_STATUS = 'h1C;

// Clearing Secondary Status leaves ACS Control of every downstream bridge as it was
task automatic test_acs_ctl_writes();
  bit [31:0] value;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int port = 1; port < NUM_PORTS; port++) begin
    host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, CFG_SEC_STATUS, 32'h001F_0000,
                 4'b1100);
    host_cfg_read(port, CFG_ACS_CTL, value);
  end

  for (int count = 0; count < 8; count++) begin
    partners[2].send(make_write(2, 5, random_length()));
    partners[5].send(make_read(5, 2, random_length()));
  end
  model_close(100000);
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

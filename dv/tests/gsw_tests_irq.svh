// ============================================================================
// gsw_tests_irq.svh : top-level tests of interrupts, hot-plug and messages
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Registers and codes
// ============================================================================
localparam int        CFG_MSI_CTL     = 'h80;
localparam int        CFG_MSI_ADDR    = 'h84;
localparam int        CFG_MSI_ADDR_HI = 'h88;
localparam int        CFG_MSI_DATA    = 'h8C;
localparam int        CFG_MSI_MASK    = 'h90;
localparam int        CFG_MSI_PENDING = 'h94;
localparam int        CFG_DPC_CONTROL = 'h1A4;

localparam bit [15:0] SLOT_EN_BUTTON   = 16'h0001;
localparam bit [15:0] SLOT_EN_FAULT    = 16'h0002;
localparam bit [15:0] SLOT_EN_PRESENCE = 16'h0008;
localparam bit [15:0] SLOT_EN_COMMAND  = 16'h0010;
localparam bit [15:0] SLOT_EN_HOTPLUG  = 16'h0020;
localparam bit [15:0] SLOT_EN_DLL      = 16'h1000;
localparam bit [15:0] SLOT_PCC_OFF     = 16'h0400;
localparam bit [15:0] SLOT_IND_OFF     = 16'h03C0;
localparam bit [15:0] SLOT_EN_EVENTS   = SLOT_EN_BUTTON | SLOT_EN_FAULT | SLOT_EN_PRESENCE |
                                         SLOT_EN_HOTPLUG | SLOT_EN_DLL;

localparam bit [15:0] STS_BUTTON   = 16'h0001;
localparam bit [15:0] STS_FAULT    = 16'h0002;
localparam bit [15:0] STS_PRESENCE = 16'h0008;
localparam bit [15:0] STS_COMMAND  = 16'h0010;
localparam bit [15:0] STS_DLL      = 16'h0100;
localparam bit [15:0] STS_ALL      = 16'h011B;

localparam bit [31:0] CMD_INTX_OFF    = 32'h0000_0406;

localparam logic [15:0] AXI_INT_MSG_INTX   = 16'h0034;
localparam logic [15:0] AXI_INT_MSG_OTHER  = 16'h003C;

localparam bit [7:0]  CODE_UNLOCK       = 8'h00;
localparam bit [7:0]  CODE_PM_NAK       = 8'h14;
localparam bit [7:0]  CODE_PM_PME       = 8'h18;
localparam bit [7:0]  CODE_ERR_COR      = 8'h30;
localparam bit [7:0]  CODE_ERR_NONFATAL = 8'h31;
localparam bit [7:0]  CODE_ERR_FATAL    = 8'h33;
localparam bit [7:0]  CODE_SLOT_POWER   = 8'h50;
localparam bit [7:0]  CODE_VENDOR_0     = 8'h7E;

// Codes that no row of the message table names
localparam bit [7:0]  UNKNOWN_CODES[3]  = '{8'h1F, 8'h40, 8'h7C};

localparam bit [63:0] MSI_BASE      = 64'h0000_0000_FEE0_0000;
localparam bit [63:0] MSI_BASE_HIGH = 64'h0000_0040_0000_0000;

// ============================================================================
// Slot drivers
// ============================================================================
task automatic press_button(input int port);
  @(posedge clk);
  slot_attn_button[port - 1] <= 1'b1;
  wait_cycles(6);
  slot_attn_button[port - 1] <= 1'b0;
  wait_cycles(6);
endtask

task automatic pulse_fault(input int port);
  @(posedge clk);
  slot_power_fault[port - 1] <= 1'b1;
  wait_cycles(6);
  slot_power_fault[port - 1] <= 1'b0;
  wait_cycles(6);
endtask

task automatic set_presence(input int port, input bit present);
  @(posedge clk);
  slot_presence[port - 1] <= present;
  wait_cycles(6);
endtask

// The test drives power good of this slot from now on
task automatic manual_power(input int port, input bit manual, input bit good = 1'b0);
  @(posedge clk);
  slot_manual_power[port - 1] <= manual;
  if (manual) slot_power_good[port - 1] <= good;
endtask

task automatic set_power_good(input int port, input bit good);
  @(posedge clk);
  slot_power_good[port - 1] <= good;
endtask

// ============================================================================
// Register access
// ============================================================================
// Slot Status alone (bytes 2 and 3), which is not a command
task automatic slot_clear(input int port, input bit [15:0] status = STS_ALL);
  /*verilator no_inline_task*/
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, CFG_SLOT_CTL, {status, 16'h0},
               4'b1100);
endtask

// Reads are checked against the model by the scoreboard
task automatic slot_read(input int port);
  /*verilator no_inline_task*/
  bit [31:0] value;
  host_cfg_read(port, CFG_SLOT_CTL, value);
endtask

task automatic msi_read(input int port);
  /*verilator no_inline_task*/
  bit [31:0] value;
  host_cfg_read(port, CFG_MSI_CTL, value);
  host_cfg_read(port, CFG_MSI_MASK, value);
  host_cfg_read(port, CFG_MSI_PENDING, value);
endtask

function automatic bit [63:0] msi_address(input int port, input bit wide);
  return (wide ? MSI_BASE_HIGH : MSI_BASE) + 64'(port * 'h10);
endfunction

task automatic msi_setup(input int port, input bit wide, input bit enable = 1'b1);
  /*verilator no_inline_task*/
  bit [63:0] address;
  address = msi_address(port, wide);
  host_cfg_write(port, CFG_MSI_ADDR, address[31:0]);
  host_cfg_write(port, CFG_MSI_ADDR_HI, address[63:32]);
  host_cfg_write(port, CFG_MSI_DATA, 32'h0000_4100 + 32'(port));
  host_cfg_write(port, CFG_MSI_CTL, {15'h0, enable, 16'h0});
endtask

task automatic msi_mask(input int port, input bit masked);
  host_cfg_write(port, CFG_MSI_MASK, {31'h0, masked});
endtask

// Hot-plug events of one port raise the bridge's interrupt
task automatic hotplug_enable(input int port, input bit [15:0] enables = SLOT_EN_EVENTS);
  /*verilator no_inline_task*/
  slot_command(port, enables | SLOT_IND_OFF);
  irq_settle();
  slot_clear(port);
endtask

// ============================================================================
// Slot events
// ============================================================================
// Every event of every slot, with MSI on odd ports and INTx on even ports
task automatic test_hp_slot_events();
  bit ok;
  irq_bring_up();
  check_slot_pins("after bring-up");
  for (int port = 1; port < NUM_PORTS; port++) begin
    slot_read(port);
    if (port % 2 == 1) msi_setup(port, port == 3);
    hotplug_enable(port, SLOT_EN_EVENTS | SLOT_EN_COMMAND);
  end
  irq_settle();

  for (int port = 1; port < NUM_PORTS; port++) begin
    // Attention button, twice while its status is set, then cleared
    press_button(port);
    irq_settle();
    slot_read(port);
    press_button(port);
    irq_settle();
    slot_clear(port, STS_BUTTON);
    irq_settle();
    slot_read(port);

    // Card out and back in
    set_presence(port, 1'b0);
    irq_settle();
    slot_read(port);
    slot_clear(port, STS_PRESENCE);
    irq_settle();
    set_presence(port, 1'b1);
    irq_settle();
    slot_read(port);
    slot_clear(port, STS_PRESENCE);
    irq_settle();

    // Power fault: the slot turns off and its link goes down
    pulse_fault(port);
    irq_settle(1000);
    slot_read(port);
    check_slot_pins($sformatf("fault on port %0d", port));
    slot_clear(port);
    irq_settle();

    // Power back on by command, Command Completed once power is good
    slot_command(port, SLOT_EN_EVENTS | SLOT_EN_COMMAND | SLOT_IND_OFF);
    wait_links_active('1, 20000, ok);
    irq_settle();
    slot_read(port);
    check_slot_pins($sformatf("power on of port %0d", port));
    slot_clear(port);
    irq_settle();

    // Indicators
    slot_command(port, SLOT_EN_EVENTS | SLOT_EN_COMMAND | 16'h0140 | 16'(port % 2) << 7);
    irq_settle();
    check_slot_pins($sformatf("indicators of port %0d", port));
    slot_read(port);
    slot_clear(port);
    irq_settle();
  end

  for (int port = 1; port < NUM_PORTS; port++) begin
    slot_read(port);
    msi_read(port);
    if (port % 2 == 1 && model_env.irq.msi_owed[port] == 0) begin
      tb_error($sformatf("no MSI predicted for bridge %0d", port));
    end
  end
  check_slot_pins("end");
  model_close();
endtask

// ============================================================================
// Power controller handshake
// ============================================================================
task automatic power_cycle_off(input int port, input bit [15:0] enables);
  slot_command(port, enables | SLOT_IND_OFF | SLOT_PCC_OFF);
  irq_settle(1000);
  slot_clear(port);
  irq_settle();
endtask

task automatic test_hp_power();
  bit        ok;
  bit [15:0] enables;
  int        port;
  port    = 2;
  enables = SLOT_EN_FAULT | SLOT_EN_PRESENCE | SLOT_EN_COMMAND | SLOT_EN_HOTPLUG;

  irq_bring_up();
  msi_setup(port, 1'b0);
  hotplug_enable(port, enables);

  // Power good late
  power_cycle_off(port, enables);
  manual_power(port, 1'b1, 1'b0);
  slot_command(port, enables | SLOT_IND_OFF);
  wait_cycles(3000);
  slot_read(port);
  check_slot_pins("powering, power good late");
  set_power_good(port, 1'b1);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  check_slot_pins("power good late");
  slot_clear(port);
  irq_settle();

  // Power good never: the power-on times out as a power fault
  power_cycle_off(port, enables);
  set_power_good(port, 1'b0);
  slot_command(port, enables | SLOT_IND_OFF);
  wait_cycles(8000);
  slot_read(port);
  check_slot_pins("powering, power good never");
  wait_cycles(model_pkg_timeout() + 1000);
  slot_read(port);
  check_slot_pins("power-on timed out");
  slot_clear(port);
  irq_settle();

  // Power fault while powering
  slot_command(port, enables | SLOT_IND_OFF);
  wait_cycles(200);
  pulse_fault(port);
  irq_settle();
  slot_read(port);
  check_slot_pins("fault while powering");
  slot_clear(port);
  irq_settle();

  // Card removed while powering, then put back
  slot_command(port, enables | SLOT_IND_OFF);
  wait_cycles(200);
  set_presence(port, 1'b0);
  irq_settle();
  slot_read(port);
  check_slot_pins("card removed while powering");
  slot_clear(port);
  irq_settle();
  set_presence(port, 1'b1);
  irq_settle();
  slot_clear(port);
  irq_settle();

  // A command written while powering completes with the power-on
  slot_command(port, enables | SLOT_IND_OFF);
  wait_cycles(200);
  slot_command(port, enables | 16'h0240);
  wait_cycles(200);
  slot_read(port);
  check_slot_pins("second command while powering");
  set_power_good(port, 1'b1);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  slot_clear(port);
  irq_settle();

  // Power good lost while On
  set_power_good(port, 1'b0);
  irq_settle(1000);
  slot_read(port);
  check_slot_pins("power good lost");
  slot_clear(port);
  irq_settle();

  // Back to the testbench power controller
  manual_power(port, 1'b0);
  slot_command(port, enables | SLOT_IND_OFF);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  check_slot_pins("end");
  model_close();
endtask

function automatic int model_pkg_timeout();
  return gsw_model_pkg::POWER_ON_TIMEOUT;
endfunction

// ============================================================================
// Slot and MSI registers
// ============================================================================
// All ones written to every slot and MSI register, read back, then cleared
task automatic irq_register_sweep();
  int offsets[$] = '{'h54, 'h58, 'h80, 'h84, 'h88, 'h8C, 'h90, 'h94};
  int writable[$] = '{'h84, 'h88, 'h8C, 'h90, 'h94};
  bit [31:0] value;
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    foreach (offsets[index]) host_cfg_read(bridge, offsets[index], value);
    foreach (writable[index]) host_cfg_write(bridge, writable[index], 32'hFFFF_FFFF);
    host_cfg_write(bridge, 'h54, 32'hFFFF_FFFF);
    if (bridge == 0) host_cfg_write(bridge, CFG_SLOT_CTL, 32'hFFFF_FFFF);
    foreach (offsets[index]) host_cfg_read(bridge, offsets[index], value);
    foreach (writable[index]) host_cfg_write(bridge, writable[index], 32'h0);
    host_cfg_read(bridge, CFG_MSI_MASK, value);
  end
endtask

// ============================================================================
// MSI masking and the no-second-message rule
// ============================================================================
task automatic test_msi_mask();
  int port;
  port = 3;
  irq_bring_up();
  irq_register_sweep();
  msi_setup(port, 1'b1);
  msi_setup(5, 1'b0);
  hotplug_enable(port, SLOT_EN_BUTTON | SLOT_EN_HOTPLUG);
  hotplug_enable(5, SLOT_EN_BUTTON | SLOT_EN_HOTPLUG);

  // One message per rising level, none while the status stays set
  press_button(port);
  irq_settle();
  press_button(port);
  irq_settle();
  msi_read(port);
  slot_clear(port);
  irq_settle();

  // Masked: pending, then sent on unmask
  msi_mask(port, 1'b1);
  press_button(port);
  irq_settle();
  msi_read(port);
  msi_mask(port, 1'b0);
  irq_settle();
  msi_read(port);
  slot_clear(port);
  irq_settle();

  // Masked, and the level falls: pending cleared, nothing sent
  msi_mask(port, 1'b1);
  press_button(port);
  irq_settle();
  slot_clear(port);
  irq_settle();
  msi_read(port);
  msi_mask(port, 1'b0);
  irq_settle();
  msi_read(port);

  // Bus Master Enable clear: pending until it is set
  host_cfg_write(port, CFG_COMMAND, CMD_NO_MASTER);
  press_button(port);
  irq_settle();
  msi_read(port);
  host_cfg_write(port, CFG_COMMAND, CMD_DEFAULT);
  irq_settle();
  msi_read(port);
  slot_clear(port);
  irq_settle();

  // MSI disabled: the bridge's INTA is used, and enabling MSI while the level
  // is high sends nothing
  msi_setup(port, 1'b1, 1'b0);
  press_button(port);
  irq_settle();
  msi_setup(port, 1'b1, 1'b1);
  irq_settle();
  msi_read(port);
  slot_clear(port);
  irq_settle();
  press_button(port);
  irq_settle();
  slot_clear(port);
  irq_settle();

  // MSI disabled with Interrupt Disable set: no INTx
  msi_setup(port, 1'b1, 1'b0);
  host_cfg_write(port, CFG_COMMAND, CMD_INTX_OFF);
  press_button(port);
  irq_settle();
  host_cfg_write(port, CFG_COMMAND, CMD_DEFAULT);
  irq_settle();
  slot_clear(port);
  irq_settle();

  // Two bridges at once, 32-bit and 64-bit addresses
  msi_setup(port, 1'b1);
  press_button(port);
  press_button(5);
  irq_settle();
  slot_clear(port);
  slot_clear(5);
  irq_settle();
  msi_read(port);
  msi_read(5);
  model_close();
endtask

// ============================================================================
// INTx aggregation
// ============================================================================
// Ports 1, 2, 3 and 4 with wires A, D, C and B all drive upstream INTA
task automatic intx_orders(input int ports[3], input int pins[3]);
  int order[3];
  int assert_order[$];
  int deassert_order[$];
  for (int first = 0; first < 3; first++) begin
    for (int second = 0; second < 3; second++) begin
      if (second == first) continue;
      assert_order.push_back(first * 3 + second);
    end
  end
  foreach (assert_order[index]) begin
    foreach (assert_order[inner]) begin
      order[0] = assert_order[index] / 3;
      order[1] = assert_order[index] % 3;
      order[2] = 3 - order[0] - order[1];
      for (int step = 0; step < 3; step++) begin
        send_intx(ports[order[step]], pins[order[step]], 1'b1);
        wait_cycles(EVENT_GAP / 2);
      end
      order[0] = assert_order[inner] / 3;
      order[1] = assert_order[inner] % 3;
      order[2] = 3 - order[0] - order[1];
      for (int step = 0; step < 3; step++) begin
        send_intx(ports[order[step]], pins[order[step]], 1'b0);
        wait_cycles(EVENT_GAP / 2);
      end
    end
  end
  irq_settle();
endtask

task automatic test_intx_swizzle();
  bit        ok;
  bit [31:0] intx_before;
  bit [31:0] drop_before;
  int        intx_sent;
  int        drop_sent;
  int        ports[3];
  int        pins[3];
  int        first_deassert;

  irq_bring_up();
  axi_read(AXI_INT_MSG_INTX, intx_before);
  axi_read(AXI_INT_MSG_DROP, drop_before);
  intx_sent = 0;
  drop_sent = 0;

  // Each wire of each port alone
  for (int port = 1; port < NUM_PORTS; port++) begin
    for (int pin = 0; pin < 4; pin++) begin
      send_intx(port, pin, 1'b1);
      wait_cycles(EVENT_GAP / 2);
      send_intx(port, pin, 1'b1);
      wait_cycles(EVENT_GAP / 2);
      send_intx(port, pin, 1'b0);
      wait_cycles(EVENT_GAP / 2);
      intx_sent += 3;
    end
  end
  irq_settle();

  // Three ports on one upstream wire, asserted and deasserted in every order
  ports = '{1, 2, 3};
  pins  = '{0, 3, 2};
  intx_orders(ports, pins);
  ports = '{4, 5, 7};
  pins  = '{1, 0, 2};
  intx_orders(ports, pins);
  intx_sent += 2 * 36 * 6;

  // A link-down clears the wires of its port only
  send_intx(4, 1, 1'b1);
  send_intx(6, 0, 1'b1);
  send_intx(2, 3, 1'b1);
  intx_sent += 3;
  irq_settle();
  phys[4].link_down(400);
  irq_settle(1500);
  wait_links_active('1, 20000, ok);
  irq_settle();
  send_intx(2, 3, 1'b0);
  irq_settle();
  send_intx(4, 1, 1'b0);
  send_intx(6, 0, 1'b0);
  intx_sent += 3;
  irq_settle();

  // Four wires fall together when their port goes down, lowest wire first
  for (int pin = 0; pin < 4; pin++) begin
    send_intx(5, pin, 1'b1);
    wait_cycles(EVENT_GAP / 2);
  end
  intx_sent += 4;
  irq_settle();
  first_deassert = model_env.egress_log[0].size();
  phys[5].link_down(400);
  irq_settle(1500);
  wait_links_active('1, 20000, ok);
  irq_settle();
  check_deassert_order(first_deassert);

  // Not TC0, and from port 0: discarded
  send_intx(1, 0, 1'b1, 1);
  send_intx(0, 0, 1'b1);
  drop_sent += 2;
  irq_settle();

  // Bridge INTA wires join the same aggregate
  hotplug_enable(2, SLOT_EN_BUTTON | SLOT_EN_HOTPLUG);
  send_intx(1, 1, 1'b1);
  intx_sent++;
  irq_settle();
  press_button(2);
  irq_settle();
  send_intx(1, 1, 1'b0);
  intx_sent++;
  irq_settle();
  slot_clear(2);
  irq_settle();

  check_counter(AXI_INT_MSG_INTX, intx_before, intx_sent, "INT_MSG_INTX");
  check_counter(AXI_INT_MSG_DROP, drop_before, drop_sent, "INT_MSG_DROP");

  // Wires asserted when port 0 goes down are forgotten and not sent again
  send_intx(3, 1, 1'b1);
  send_intx(6, 2, 1'b1);
  irq_settle();
  phys[0].link_down(400);
  wait_cycles(1000);
  wait_links_active('1, 40000, ok);
  if (!ok) return;
  enumerate_full();
  irq_settle(2000);
  model_close();
endtask

// Deassert_INTx messages after an index of the port 0 log go lowest wire first
task automatic check_deassert_order(input int first);
  int last_pin;
  last_pin = -1;
  for (int index = first; index < model_env.egress_log[0].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp tlp;
    tlp = model_env.egress_log[0][index];
    if (tlp.is_msg() && tlp.msg_code() >= CODE_DEASSERT_INTA &&
        tlp.msg_code() <= CODE_DEASSERT_INTA + 3) begin
      if (int'(tlp.msg_code() - CODE_DEASSERT_INTA) <= last_pin) begin
        tb_error($sformatf("Deassert_INT%s sent after Deassert_INT%s",
                           string'(8'h41 + tlp.msg_code() - CODE_DEASSERT_INTA),
                           string'(8'h41 + 8'(last_pin))));
      end
      last_pin = int'(tlp.msg_code() - CODE_DEASSERT_INTA);
    end
  end
  if (last_pin < 0) tb_error("no Deassert_INTx sent after the link-down");
endtask

// ============================================================================
// PME_Turn_Off and PME_TO_Ack
// ============================================================================
task automatic test_pme_turn_off();
  bit        ok;
  bit [31:0] bcast_before;
  bit [31:0] drop_before;
  bit [31:0] other_before;
  int        answers_before;
  int        acks_before;

  pme_responder_start();
  irq_bring_up();
  axi_read(AXI_INT_MSG_BCAST, bcast_before);
  axi_read(AXI_INT_BCAST_DROP, drop_before);
  axi_read(AXI_INT_MSG_OTHER, other_before);
  answers_before = pme_responder.answers;
  for (int port = 1; port < NUM_PORTS; port++) begin
    pme_responder.delay[port] = 50 + $urandom_range(500);
  end

  // Every link up
  turn_off();
  irq_settle(1500);
  for (int port = 1; port < NUM_PORTS; port++) begin
    if (pme_responder.turn_offs[port] != 1) begin
      tb_error($sformatf("port %0d received %0d PME_Turn_Off", port,
                         pme_responder.turn_offs[port]));
    end
  end

  // One link held down
  phys[3].hold_down = 1'b1;
  wait_cycles(500);
  turn_off();
  irq_settle(1500);
  phys[3].hold_down = 1'b0;
  wait_links_active('1, 20000, ok);
  if (pme_responder.turn_offs[3] != 1) tb_error("PME_Turn_Off copied to a port that was down");

  // A link that goes down before its PME_TO_Ack
  pme_responder.answer[5] = 1'b0;
  turn_off();
  wait_cycles(2000);
  phys[5].link_down(400);
  irq_settle(1500);
  wait_links_active('1, 20000, ok);
  pme_responder.answer[5] = 1'b1;

  // A second PME_Turn_Off while a slow port still owes its answer
  pme_responder.delay[6] = 1500;
  turn_off();
  wait_cycles(700);
  turn_off();
  irq_settle(4000);
  pme_responder.delay[6] = 100;

  // An unsolicited PME_TO_Ack is consumed
  partners[2].send(tlp_message(CODE_PME_TO_ACK, ROUTE_GATHER, source_rid(2)));
  irq_settle();

  acks_before = upstream_count(CODE_PME_TO_ACK);
  if (acks_before != model_env.irq.pme_acks_owed) begin
    tb_error($sformatf("%0d PME_TO_Ack sent on port 0, %0d expected", acks_before,
                       model_env.irq.pme_acks_owed));
  end
  check_counter(AXI_INT_MSG_BCAST, bcast_before, 5, "INT_MSG_BCAST");
  check_counter(AXI_INT_BCAST_DROP, drop_before, 1, "INT_BCAST_DROP");
  check_counter(AXI_INT_MSG_OTHER, other_before, pme_responder.answers - answers_before + 1,
                "INT_MSG_OTHER");
  model_close();
endtask

// ============================================================================
// Message table
// ============================================================================
// One message for each row of the internal function's table, from port 0 and
// from below, each counted once. Only the TC0 broadcasts without data from
// port 0 are copied.
task automatic test_msg_table();
  localparam logic [15:0] AXI_INT_MSG_ERR = 16'h0038;
  localparam bit [7:0]    CODE_OBSOLETE   = 8'h41;
  bit [31:0] bcast_before;
  bit [31:0] intx_before;
  bit [31:0] err_before;
  bit [31:0] other_before;
  bit [31:0] drop_before;
  bit [31:0] bcast_drop_before;
  bit [31:0] posted_drop_before;
  dw_q_t     one_dw;

  irq_bring_up();
  axi_read(AXI_INT_MSG_BCAST, bcast_before);
  axi_read(AXI_INT_MSG_INTX, intx_before);
  axi_read(AXI_INT_MSG_ERR, err_before);
  axi_read(AXI_INT_MSG_OTHER, other_before);
  axi_read(AXI_INT_MSG_DROP, drop_before);
  axi_read(AXI_INT_BCAST_DROP, bcast_drop_before);
  axi_read(AXI_INT_P_DROP, posted_drop_before);
  one_dw.push_back(32'hC0DE_0001);

  // Broadcasts from port 0: copied, or dropped for a TC other than 0 or for data
  partners[0].send(tlp_message(CODE_UNLOCK, ROUTE_BCAST, HOST_RID));
  partners[0].send(tlp_message(CODE_VENDOR_0, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0,
                               32'h0000_1AB0));
  partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0,
                               32'h0000_1AB1, , 3));
  partners[0].send(tlp_message(CODE_PME_TURN_OFF, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0, 32'h0,
                               , 2));
  partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0,
                               32'h0000_1AB2, one_dw));
  irq_settle();

  // Local messages from port 0
  partners[0].send(tlp_message(CODE_SLOT_POWER, ROUTE_LOCAL, HOST_RID));
  partners[0].send(tlp_message(CODE_VENDOR_1, ROUTE_LOCAL, HOST_RID));
  partners[0].send(tlp_message(CODE_VENDOR_0, ROUTE_LOCAL, HOST_RID));
  partners[0].send(tlp_message(CODE_ERR_COR, ROUTE_TO_RC, HOST_RID));
  partners[0].send(tlp_message(CODE_ASSERT_INTA, ROUTE_LOCAL, HOST_RID));
  irq_settle();

  // Messages from below that the table does not take
  partners[3].send(tlp_message(CODE_SLOT_POWER, ROUTE_LOCAL, source_rid(3)));
  partners[2].send(tlp_message(CODE_PME_TURN_OFF, ROUTE_BCAST, source_rid(2)));
  partners[2].send(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, source_rid(2)));
  partners[5].send(tlp_message(CODE_VENDOR_1, ROUTE_LOCAL, source_rid(5)));
  send_intx(1, 0, 1'b1, 1);
  partners[4].send(tlp_message(CODE_OBSOLETE, ROUTE_LOCAL, source_rid(4)));
  irq_settle();

  check_counter(AXI_INT_MSG_BCAST, bcast_before, 2, "INT_MSG_BCAST");
  check_counter(AXI_INT_MSG_INTX, intx_before, 0, "INT_MSG_INTX");
  check_counter(AXI_INT_MSG_ERR, err_before, 0, "INT_MSG_ERR");
  check_counter(AXI_INT_MSG_OTHER, other_before, 4, "INT_MSG_OTHER");
  check_counter(AXI_INT_MSG_DROP, drop_before, 10, "INT_MSG_DROP");
  check_counter(AXI_INT_BCAST_DROP, bcast_drop_before, 0, "INT_BCAST_DROP");
  check_counter(AXI_INT_P_DROP, posted_drop_before, 0, "INT_POSTED_DROP");
  model_close();
endtask

// ============================================================================
// Unsupported messages
// ============================================================================
localparam bit [31:0] UNC_UNSUPPORTED_ONLY = 32'h0010_0000;
localparam bit [31:0] COR_ADVISORY_BIT     = 32'h0000_2000;
localparam bit [31:0] BRIDGE0_SEV_UR_FATAL = 32'h0016_2010;

// One message alone, then the AER registers of its bridge read, checked and
// cleared. A header with data carries the single data DW 00000001.
task automatic msg_log_case(input int port, input bit [31:0] word0, input bit [31:0] word1,
                            input bit [31:0] word2, input bit [31:0] word3, input bit logged,
                            input string name);
  /*verilator no_inline_task*/
  dw_q_t       header;
  dw_q_t       data;
  logic [31:0] drop_before;
  logic [31:0] value;
  int          logged_before;

  header.push_back(word0);
  header.push_back(word1);
  header.push_back(word2);
  header.push_back(word3);
  if (word0[30]) data.push_back(32'h0000_0001);
  axi_read(AXI_INT_MSG_DROP, drop_before);
  logged_before = model_env.model.errors_logged;
  tb_note($sformatf("port %0d: %s", port, name));
  partners[port].send(tlp_raw(header, data));
  settle_errors();

  // Unsupported Request with its header, never advisory
  axi_read(cfg_window(port, CFG_AER_UNC_STS), value);
  if (value != (logged ? UNC_UNSUPPORTED_ONLY : 32'h0)) begin
    tb_error($sformatf("port %0d, %s: uncorrectable status %08h", port, name, value));
  end
  axi_read(cfg_window(port, CFG_AER_COR_STS), value);
  if ((value & COR_ADVISORY_BIT) != 0) begin
    tb_error($sformatf("port %0d, %s: correctable status %08h", port, name, value));
  end
  if (logged) begin
    axi_read(cfg_window(port, CFG_AER_POINTER), value);
    if (value[4:0] != 5'd20) begin
      tb_error($sformatf("port %0d, %s: First Error Pointer %0d", port, name, value[4:0]));
    end
    foreach (header[index]) begin
      axi_read(cfg_window(port, CFG_AER_HEADER + 4 * index), value);
      if (value != header[index]) begin
        tb_error($sformatf("port %0d, %s: Header Log DW %0d %08h, expected %08h", port, name,
                           index, value, header[index]));
      end
    end
  end
  if (model_env.model.errors_logged - logged_before != int'(logged)) begin
    tb_error($sformatf("port %0d, %s: the model logged %0d errors", port, name,
                       model_env.model.errors_logged - logged_before));
  end
  check_err_regs(port);
  check_counter(AXI_INT_MSG_DROP, drop_before, 1, $sformatf("port %0d, %s: INT_MSG_DROP", port,
                                                            name));
  clear_err_status(port);
endtask

// Messages of the last row of the message table and those that routing
// refuses are logged once at the bridge of their arrival port. A TC1 message
// and a broadcast with data from port 0 are discarded without an error.
task automatic test_msg_unsupported_log();
  bit          ok;
  int          mark;
  logic [31:0] value;

  irq_bring_up();
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) check_err_regs(bridge);

  // Last row, from the partner of port 7
  msg_log_case(7, 32'h3400_0000, 32'h3900_007E, 32'h0000_1AF4, 32'h0000_0000, 1'b1,
               "Vendor_Defined Type 0, local");
  msg_log_case(7, 32'h7400_0001, 32'h3900_0050, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "Set_Slot_Power_Limit");
  msg_log_case(7, 32'h3400_0000, 32'h3900_0010, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "LTR");
  msg_log_case(7, 32'h3500_0000, 32'h3900_001F, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "code 1F, gathered");

  // Last row, from the partner of port 0
  msg_log_case(0, 32'h3400_0000, 32'h0010_007E, 32'h0000_1AF4, 32'h0000_0000, 1'b1,
               "Vendor_Defined Type 0, local");
  msg_log_case(0, 32'h3200_0000, 32'h0010_007E, 32'h0200_0000, 32'h0000_0000, 1'b1,
               "Vendor_Defined Type 0 by ID to the internal bus");
  msg_log_case(0, 32'h3000_0000, 32'h0010_0030, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "ERR_COR");
  msg_log_case(0, 32'h3400_0000, 32'h0010_0020, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "Assert_INTA");
  msg_log_case(0, 32'h3400_0000, 32'h0010_0025, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "Deassert_INTB");

  // Refused by routing
  msg_log_case(7, 32'h3300_0000, 32'h3900_0019, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "PME_Turn_Off");
  msg_log_case(0, 32'h3500_0000, 32'h0010_001B, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "PME_TO_Ack");
  msg_log_case(0, 32'h3000_0000, 32'h0010_0018, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "PM_PME");

  // First two rows
  msg_log_case(7, 32'h3410_0000, 32'h3900_0010, 32'h0000_0000, 32'h0000_0000, 1'b0,
               "LTR on TC1");
  msg_log_case(0, 32'h7300_0001, 32'h0010_007E, 32'h0000_1AF4, 32'h0000_0000, 1'b0,
               "Vendor_Defined Type 0 broadcast with data");

  // Reported by severity: ERR_NONFATAL under the Non-Fatal and UR Reporting
  // Enables, and ERR_FATAL under SERR# Enable and UR Reporting Enable
  mark = model_env.egress_log[0].size();
  set_reporting(7, 4'b1010, 1'b0);
  err_cfg_write(0, CFG_AER_UNC_SEV, BRIDGE0_SEV_UR_FATAL, 4'hF);
  set_reporting(0, 4'b1000, 1'b1);
  msg_log_case(7, 32'h3400_0000, 32'h3900_0010, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "LTR, reported");
  msg_log_case(0, 32'h3400_0000, 32'h0010_0020, 32'h0000_0000, 32'h0000_0000, 1'b1,
               "Assert_INTA, reported");
  irq_settle();
  check_err_messages(mark, 7, 0, 0, 1, 0, 0, "unsupported message, non-fatal");
  check_err_messages(mark, 0, 0, 0, 0, 1, 1, "unsupported message, fatal");

  // Containment of port 7 with Trigger Enable 10, reported by the trigger alone
  mark = model_env.egress_log[0].size();
  set_dpc(7, 2'b10, 1'b0);
  msg_log_case(7, 32'h3400_0000, 32'h3900_007E, 32'h0000_1AF4, 32'h0000_0000, 1'b1,
               "Vendor_Defined Type 0, local, contained");
  axi_read(cfg_window(7, CFG_DPC_STS), value);
  if (value[2:0] != 3'b001) tb_error($sformatf("port 7: DPC status %08h", value));
  check_err_messages(mark, 7, 0, 0, 0, 0, 0, "unsupported message, containment");
  release_dpc(7);
  wait_links_active(8'h80, 20000, ok);
  if (!ok) tb_error("port 7 did not return after the release");
  set_dpc(7, 2'b00, 1'b0);
  set_reporting(7, 4'b0000, 1'b0);
  set_reporting(0, 4'b0000, 1'b0);

  model_close();
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) check_err_regs(bridge);
endtask

// ============================================================================
// Message table, row by row
// ============================================================================
// Outcome of one message: sent on by routing, or taken by the internal
// function under one row of its table. A vendor-defined type 1 message that
// routing refuses is logged and still counted under its own row.
typedef enum int {
  TABLE_FORWARD,
  TABLE_COPY,
  TABLE_DISCARD,
  TABLE_ERR,
  TABLE_INTX,
  TABLE_OTHER,
  TABLE_UR,
  TABLE_UR_OTHER
} table_action_e;

typedef struct {
  int            port;
  bit [7:0]      code;
  bit [2:0]      route;
  int            tc;
  int            data_dws;
  bit [31:0]     dw2;
  bit [31:0]     dw3;
  table_action_e action;
  int            dest;
} table_case_t;

// INT_UR_CPL to INT_UP_DROP
localparam logic [15:0] AXI_INT_COUNTERS = 16'h0024;
localparam int          INT_COUNTERS     = 12;
localparam int          COUNT_MSG_BCAST  = 3;
localparam int          COUNT_MSG_INTX   = 4;
localparam int          COUNT_MSG_ERR    = 5;
localparam int          COUNT_MSG_OTHER  = 6;
localparam int          COUNT_MSG_DROP   = 8;
localparam int          COUNT_FWD_DROP   = 10;

localparam bit [4:0]    POINTER_UR       = 5'd20;
localparam bit [15:0]   TABLE_VENDOR     = 16'h1AF4;
localparam int          NO_REPORT        = -1;
localparam int          TABLE_BRIDGES[3] = '{0, 2, 5};

// In the prefetchable window of bridge 0 and of no downstream bridge
localparam bit [63:0]   UPSTREAM_ONLY_MEMORY = {PREF_UPPER_BASE + 32'h1, 32'h2000_0000};

// A message is taken and its results have left within a few hundred cycles.
// The wait is bounded, so that a TLP the model owes in vain does not hold
// every later message until the watchdog.
localparam int unsigned TABLE_ACKED      = 3000;
localparam int unsigned TABLE_OWED       = 300;

table_case_t table_cases[$];
logic [31:0] table_counts[INT_COUNTERS];
int          table_report[NUM_PORTS];
bit          table_masked[NUM_PORTS];

function automatic string int_counter_name(input int index);
  case (index)
    0:       return "INT_UR_CPL";
    1:       return "INT_POSTED_DROP";
    2:       return "INT_CPL_DROP";
    3:       return "INT_MSG_BCAST";
    4:       return "INT_MSG_INTX";
    5:       return "INT_MSG_ERR";
    6:       return "INT_MSG_OTHER";
    7:       return "INT_CA_CPL";
    8:       return "INT_MSG_DROP";
    9:       return "INT_BCAST_DROP";
    10:      return "INT_ERR_FWD_DROP";
    default: return "INT_UP_DROP";
  endcase
endfunction

function automatic string route_name(input bit [2:0] route);
  case (route)
    ROUTE_TO_RC:   return "to the RC";
    ROUTE_BY_ADDR: return "by address";
    ROUTE_BY_ID:   return "by ID";
    ROUTE_BCAST:   return "broadcast";
    ROUTE_LOCAL:   return "local";
    ROUTE_GATHER:  return "gathered";
    default:       return "reserved routing";
  endcase
endfunction

function automatic string table_name(input table_case_t entry);
  return $sformatf("code %02h %s TC%0d with %0d data DWs from port %0d", entry.code,
                   route_name(entry.route), entry.tc, entry.data_dws, entry.port);
endfunction

function automatic bit [63:0] window_address(input int port, input bit [63:0] offset);
  return 64'(port_window(port)) + offset;
endfunction

// An address fills DWs 2 and 3, a target bus byte 8, and a vendor-defined
// message carries its vendor ID in bytes 10 and 11
function automatic table_case_t table_case(input int port, input bit [7:0] code,
                                           input bit [2:0] route, input table_action_e action,
                                           input int tc = 0, input int data_dws = 0,
                                           input bit [63:0] target = 64'h0,
                                           input int dest = -1);
  table_case_t entry;
  entry.port     = port;
  entry.code     = code;
  entry.route    = route;
  entry.tc       = tc;
  entry.data_dws = data_dws;
  entry.action   = action;
  entry.dest     = dest;
  entry.dw2      = 32'h0;
  entry.dw3      = 32'h0;
  if (route == ROUTE_BY_ADDR) begin
    {entry.dw2, entry.dw3} = target;
  end else begin
    if (route == ROUTE_BY_ID) entry.dw2[31:24] = target[7:0];
    if (code == CODE_VENDOR_0 || code == CODE_VENDOR_1) entry.dw2[15:0] = TABLE_VENDOR;
  end
  return entry;
endfunction

function automatic void table_add(input int port, input bit [7:0] code, input bit [2:0] route,
                                  input table_action_e action, input int tc = 0,
                                  input int data_dws = 0, input bit [63:0] target = 64'h0,
                                  input int dest = -1);
  table_cases.push_back(table_case(port, code, route, action, tc, data_dws, target, dest));
endfunction

function automatic bit table_logged(input table_case_t entry);
  return entry.action inside {TABLE_UR, TABLE_UR_OTHER};
endfunction

function automatic gsw_tlp table_message(input table_case_t entry);
  dw_q_t data;
  for (int index = 0; index < entry.data_dws; index++) begin
    data.push_back(32'hDA7A_0000 + 32'(index));
  end
  return tlp_message(entry.code, entry.route, source_rid(entry.port), 8'h00, entry.dw2,
                     entry.dw3, data, entry.tc);
endfunction

// ============================================================================
// Expected table
// ============================================================================
// Messages from port 0 and from ports 2 and 5
function automatic void table_fill();
  table_cases.delete();

  // TC other than 0
  table_add(0, CODE_UNLOCK, ROUTE_BCAST, TABLE_DISCARD, 1);
  table_add(0, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_DISCARD, 2);
  table_add(0, CODE_VENDOR_0, ROUTE_BCAST, TABLE_DISCARD, 3);
  table_add(0, CODE_SLOT_POWER, ROUTE_LOCAL, TABLE_DISCARD, 4, 1);
  table_add(0, UNKNOWN_CODES[2], ROUTE_LOCAL, TABLE_DISCARD, 5);
  table_add(0, UNKNOWN_CODES[0], ROUTE_BY_ID, TABLE_DISCARD, 6, 0, INTERNAL_BUS);
  table_add(2, CODE_ASSERT_INTA, ROUTE_LOCAL, TABLE_DISCARD, 1);
  table_add(2, CODE_ERR_COR, ROUTE_TO_RC, TABLE_DISCARD, 2);
  table_add(5, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_DISCARD, 3);
  table_add(5, CODE_ERR_FATAL, ROUTE_TO_RC, TABLE_DISCARD, 1);
  table_add(5, UNKNOWN_CODES[1], ROUTE_LOCAL, TABLE_DISCARD, 7);
  table_add(5, UNKNOWN_CODES[2], ROUTE_BY_ID, TABLE_DISCARD, 3, 0, INTERNAL_BUS);
  table_add(0, CODE_ERR_COR, ROUTE_TO_RC, TABLE_DISCARD, 3);
  table_add(0, CODE_ERR_FATAL, ROUTE_TO_RC, TABLE_DISCARD, 6);

  // TC other than 0 where routing refuses the message: logged as well
  table_add(0, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_UR, 1);
  table_add(0, UNKNOWN_CODES[2], ROUTE_BY_ID, TABLE_UR, 5, 0, FOREIGN_BUS);
  table_add(2, UNKNOWN_CODES[0], ROUTE_BCAST, TABLE_UR, 1);
  table_add(2, CODE_VENDOR_1, ROUTE_BCAST, TABLE_UR, 2);
  table_add(5, UNKNOWN_CODES[1], ROUTE_BY_ADDR, TABLE_UR, 4, 0, UPSTREAM_ONLY_MEMORY);

  // Vendor-defined and not broadcast, so TC other than 0 goes on to later rows
  table_add(0, CODE_VENDOR_1, ROUTE_LOCAL, TABLE_OTHER, 1);
  table_add(0, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 2, 0, INTERNAL_BUS);
  table_add(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR, 3);
  table_add(5, CODE_VENDOR_1, ROUTE_GATHER, TABLE_OTHER, 2);
  table_add(0, CODE_VENDOR_1, ROUTE_TO_RC, TABLE_UR_OTHER, 2);

  // Broadcast with data, port 0
  table_add(0, CODE_UNLOCK, ROUTE_BCAST, TABLE_DISCARD, 0, 1);
  table_add(0, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_DISCARD, 0, 1);
  table_add(0, CODE_VENDOR_1, ROUTE_BCAST, TABLE_DISCARD, 0, 2);
  table_add(0, UNKNOWN_CODES[0], ROUTE_BCAST, TABLE_DISCARD, 0, 1);
  table_add(2, CODE_VENDOR_0, ROUTE_BCAST, TABLE_UR, 0, 1);
  table_add(5, CODE_VENDOR_1, ROUTE_BCAST, TABLE_UR_OTHER, 0, 2);

  // Broadcast copies from port 0
  table_add(0, CODE_UNLOCK, ROUTE_BCAST, TABLE_COPY);
  table_add(0, CODE_VENDOR_0, ROUTE_BCAST, TABLE_COPY);
  table_add(0, CODE_VENDOR_1, ROUTE_BCAST, TABLE_COPY);
  table_add(0, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_COPY);
  table_add(0, CODE_UNLOCK, ROUTE_LOCAL, TABLE_UR);
  table_add(0, CODE_PME_TURN_OFF, ROUTE_LOCAL, TABLE_UR);
  table_add(0, UNKNOWN_CODES[1], ROUTE_BCAST, TABLE_UR);
  table_add(2, CODE_UNLOCK, ROUTE_BCAST, TABLE_UR);
  table_add(2, CODE_VENDOR_0, ROUTE_BCAST, TABLE_UR);
  table_add(2, CODE_VENDOR_1, ROUTE_BCAST, TABLE_UR_OTHER);
  table_add(5, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_UR);
  table_add(5, UNKNOWN_CODES[0], ROUTE_BCAST, TABLE_UR);

  // ERR messages
  table_add(2, CODE_ERR_COR, ROUTE_TO_RC, TABLE_ERR);
  table_add(2, CODE_ERR_FATAL, ROUTE_TO_RC, TABLE_ERR);
  table_add(5, CODE_ERR_NONFATAL, ROUTE_TO_RC, TABLE_ERR);
  table_add(0, CODE_ERR_COR, ROUTE_TO_RC, TABLE_UR);
  table_add(0, CODE_ERR_NONFATAL, ROUTE_TO_RC, TABLE_UR);
  table_add(0, CODE_ERR_FATAL, ROUTE_LOCAL, TABLE_UR);
  table_add(0, CODE_ERR_NONFATAL, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(2, CODE_ERR_COR, ROUTE_GATHER, TABLE_UR);
  table_add(5, CODE_ERR_NONFATAL, ROUTE_LOCAL, TABLE_UR);
  table_add(5, CODE_ERR_COR, ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, window_address(2, 'h1000), 2);

  // INTx messages
  table_add(2, CODE_ASSERT_INTA + 8'd1, ROUTE_LOCAL, TABLE_INTX);
  table_add(2, CODE_DEASSERT_INTA + 8'd1, ROUTE_LOCAL, TABLE_INTX);
  table_add(5, CODE_ASSERT_INTA + 8'd3, ROUTE_LOCAL, TABLE_INTX);
  table_add(5, CODE_DEASSERT_INTA + 8'd3, ROUTE_LOCAL, TABLE_INTX);
  table_add(0, CODE_ASSERT_INTA, ROUTE_LOCAL, TABLE_UR);
  table_add(0, CODE_DEASSERT_INTA + 8'd1, ROUTE_LOCAL, TABLE_UR);
  table_add(2, CODE_ASSERT_INTA + 8'd2, ROUTE_GATHER, TABLE_UR);
  table_add(5, CODE_ASSERT_INTA, ROUTE_TO_RC, TABLE_FORWARD, 0, 0, 64'h0, 0);

  // PME_TO_Ack and PM_PME
  table_add(2, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_OTHER);
  table_add(5, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_OTHER);
  table_add(0, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_UR);
  table_add(2, CODE_PME_TO_ACK, ROUTE_LOCAL, TABLE_UR);
  table_add(5, CODE_PME_TO_ACK, ROUTE_TO_RC, TABLE_FORWARD, 0, 0, 64'h0, 0);
  table_add(0, CODE_PM_PME, ROUTE_TO_RC, TABLE_UR);
  table_add(2, CODE_PM_PME, ROUTE_TO_RC, TABLE_FORWARD, 0, 0, 64'h0, 0);

  // Set_Slot_Power_Limit
  table_add(0, CODE_SLOT_POWER, ROUTE_LOCAL, TABLE_OTHER, 0, 1);
  table_add(2, CODE_SLOT_POWER, ROUTE_LOCAL, TABLE_UR, 0, 1);
  table_add(5, CODE_SLOT_POWER, ROUTE_LOCAL, TABLE_UR, 0, 1);
  table_add(0, CODE_SLOT_POWER, ROUTE_TO_RC, TABLE_UR, 0, 1);

  // Vendor-defined type 1, with every routing
  table_add(0, CODE_VENDOR_1, ROUTE_LOCAL, TABLE_OTHER);
  table_add(0, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_OTHER, 0, 0, INTERNAL_BUS);
  table_add(2, CODE_VENDOR_1, ROUTE_LOCAL, TABLE_OTHER, 0, 1);
  table_add(5, CODE_VENDOR_1, ROUTE_GATHER, TABLE_OTHER);
  table_add(5, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_OTHER, 0, 0, INTERNAL_BUS);
  table_add(0, CODE_VENDOR_1, ROUTE_TO_RC, TABLE_UR_OTHER);
  table_add(0, CODE_VENDOR_1, ROUTE_GATHER, TABLE_UR_OTHER);
  table_add(0, CODE_VENDOR_1, ROUTE_BY_ADDR, TABLE_UR_OTHER, 0, 0, UNCLAIMED_MEMORY);
  table_add(0, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_UR_OTHER, 0, 0, UPSTREAM_BUS);
  table_add(0, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_UR_OTHER, 0, 0, FOREIGN_BUS);
  table_add(2, CODE_VENDOR_1, ROUTE_BY_ADDR, TABLE_UR_OTHER, 0, 0, window_address(2, 'h3000));
  table_add(2, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_UR_OTHER, 0, 0, port_bus(2));
  table_add(5, CODE_VENDOR_1, ROUTE_BY_ADDR, TABLE_UR_OTHER, 0, 0, UPSTREAM_ONLY_MEMORY);
  table_add(2, CODE_VENDOR_1, ROUTE_TO_RC, TABLE_FORWARD, 0, 0, 64'h0, 0);
  table_add(0, CODE_VENDOR_1, ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, window_address(5, 'h2000), 5);
  table_add(2, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_FORWARD, 0, 0, port_bus(5), 5);

  // Any other message, from port 0
  foreach (UNKNOWN_CODES[index]) table_add(0, UNKNOWN_CODES[index], ROUTE_LOCAL, TABLE_UR);
  table_add(0, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR);
  table_add(0, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR, 0, 1);
  table_add(0, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(0, CODE_PM_NAK, ROUTE_LOCAL, TABLE_UR);
  table_add(0, UNKNOWN_CODES[0], ROUTE_GATHER, TABLE_UR);
  table_add(0, UNKNOWN_CODES[0], ROUTE_TO_RC, TABLE_UR);
  table_add(0, UNKNOWN_CODES[2], ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(0, UNKNOWN_CODES[1], ROUTE_BY_ADDR, TABLE_UR, 0, 0, UNCLAIMED_MEMORY);
  table_add(0, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, UPSTREAM_BUS);
  table_add(0, UNKNOWN_CODES[1], ROUTE_BY_ID, TABLE_UR, 0, 0, FOREIGN_BUS);
  table_add(0, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, window_address(2, 'h1000), 2);
  table_add(0, UNKNOWN_CODES[0], ROUTE_BY_ID, TABLE_FORWARD, 0, 0, port_bus(5), 5);

  // Any other message, from port 2
  table_add(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR);
  table_add(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR, 0, 2);
  table_add(2, UNKNOWN_CODES[0], ROUTE_GATHER, TABLE_UR);
  table_add(2, UNKNOWN_CODES[1], ROUTE_LOCAL, TABLE_UR);
  table_add(2, UNKNOWN_CODES[2], ROUTE_GATHER, TABLE_UR);
  table_add(2, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0, window_address(2, 'h3000));
  table_add(2, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, port_bus(2));
  table_add(2, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(2, CODE_ERR_COR, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(2, UNKNOWN_CODES[0], ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, window_address(5, 'h1000), 5);
  table_add(2, UNKNOWN_CODES[0], ROUTE_TO_RC, TABLE_FORWARD, 0, 0, 64'h0, 0);

  // Any other message, from port 5
  foreach (UNKNOWN_CODES[index]) table_add(5, UNKNOWN_CODES[index], ROUTE_LOCAL, TABLE_UR);
  table_add(5, CODE_VENDOR_0, ROUTE_GATHER, TABLE_UR);
  table_add(5, UNKNOWN_CODES[0], ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS);
  table_add(5, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0, UPSTREAM_ONLY_MEMORY);
  table_add(5, UNKNOWN_CODES[1], ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, HOST_MEMORY, 0);
  table_add(5, UNKNOWN_CODES[2], ROUTE_BY_ID, TABLE_FORWARD, 0, 0, FOREIGN_BUS, 0);
  table_add(5, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_FORWARD, 0, 0, port_bus(2), 2);
endfunction

// ============================================================================
// One message
// ============================================================================
function automatic int delivered_since(input int port, input int first, input bit [7:0] code);
  int count;
  count = 0;
  for (int index = first; index < model_env.egress_log[port].size(); index++) begin
    if (model_env.egress_log[port][index].is_msg() &&
        model_env.egress_log[port][index].msg_code() == code) begin
      count++;
    end
  end
  return count;
endfunction

task automatic table_start();
  for (int index = 0; index < INT_COUNTERS; index++) begin
    axi_read(AXI_INT_COUNTERS + 16'(4 * index), table_counts[index]);
  end
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    table_report[bridge] = NO_REPORT;
    table_masked[bridge] = 1'b0;
  end
endtask

// Each counter moves by the events of this message alone
task automatic table_check_counters(input table_case_t entry, input int answers,
                                    input string name);
  int          expected[INT_COUNTERS];
  logic [31:0] value;
  foreach (expected[index]) expected[index] = 0;
  case (entry.action)
    TABLE_COPY:                  expected[COUNT_MSG_BCAST]++;
    TABLE_DISCARD, TABLE_UR:     expected[COUNT_MSG_DROP]++;
    TABLE_INTX:                  expected[COUNT_MSG_INTX]++;
    TABLE_OTHER, TABLE_UR_OTHER: expected[COUNT_MSG_OTHER]++;
    TABLE_ERR: begin
      expected[COUNT_MSG_ERR]++;
      expected[COUNT_FWD_DROP]++;
    end
    default: begin
    end
  endcase
  expected[COUNT_MSG_OTHER] += answers;
  for (int index = 0; index < INT_COUNTERS; index++) begin
    axi_read(AXI_INT_COUNTERS + 16'(4 * index), value);
    if (value - table_counts[index] != 32'(expected[index])) begin
      tb_error($sformatf("%s: %s rose by %0d, expected %0d", name, int_counter_name(index),
                         value - table_counts[index], expected[index]));
    end
    table_counts[index] = value;
  end
endtask

// A copy reaches every downstream port, a routed message its destination, and
// nothing else leaves with the message's code
task automatic table_check_delivery(input table_case_t entry, input int marks[NUM_PORTS],
                                    input string name);
  for (int port = 0; port < NUM_PORTS; port++) begin
    int expected;
    int seen;
    if (port == 0 && (entry.action == TABLE_ERR || entry.action == TABLE_INTX ||
                      entry.code inside {CODE_ERR_COR, CODE_ERR_NONFATAL, CODE_ERR_FATAL})) begin
      continue;
    end
    expected = int'((entry.action == TABLE_COPY && port != 0) ||
                    (entry.action == TABLE_FORWARD && port == entry.dest));
    seen = delivered_since(port, marks[port], entry.code);
    if (seen != expected) begin
      tb_error($sformatf("%s: %0d messages with its code left port %0d, expected %0d", name, seen,
                         port, expected));
    end
  end
endtask

// Error messages of the arrival bridge: the one that an Unsupported Request
// requests under the bridge's settings, and no other
task automatic table_check_reports(input table_case_t entry, input int mark, input string name);
  bit [7:0] codes[3];
  codes = '{CODE_ERR_COR, CODE_ERR_NONFATAL, CODE_ERR_FATAL};
  foreach (codes[index]) begin
    int expected;
    int seen;
    expected = int'(table_logged(entry) && !table_masked[entry.port] &&
                    table_report[entry.port] == int'(codes[index]));
    seen     = err_messages_since(mark, entry.port, codes[index]);
    if (seen != expected) begin
      tb_error($sformatf("%s: bridge %0d sent %0d messages %02h, expected %0d", name, entry.port,
                         seen, codes[index], expected));
    end
  end
endtask

// First Error Pointer and the four DWs of the Header Log
task automatic table_read_log(input int bridge, output logic [31:0] log[5]);
  axi_read(cfg_window(bridge, CFG_AER_POINTER), log[0]);
  for (int index = 0; index < 4; index++) begin
    axi_read(cfg_window(bridge, CFG_AER_HEADER + 4 * index), log[1 + index]);
  end
endtask

// Status, First Error Pointer and Header Log of a bridge, against the table
// and against the model
task automatic table_check_aer(input int bridge, input logic [31:0] status,
                               input logic [31:0] log[5], input string name);
  int          offsets[7];
  logic [31:0] expected[7];
  logic [31:0] seen[7];
  logic [31:0] value;
  logic [31:0] known;
  bit          wrong;
  offsets  = '{CFG_AER_UNC_STS, CFG_AER_COR_STS, CFG_AER_POINTER, CFG_AER_HEADER,
               CFG_AER_HEADER + 4, CFG_AER_HEADER + 8, CFG_AER_HEADER + 12};
  expected = '{status, 32'h0, log[0], log[1], log[2], log[3], log[4]};
  wrong = 1'b0;
  foreach (offsets[index]) begin
    axi_read(cfg_window(bridge, offsets[index]), seen[index]);
    model_env.model.bridges[bridge].read(offsets[index] / 4, value, known);
    if (seen[index] != expected[index]) wrong = 1'b1;
    if (((seen[index] ^ value) & known) != 0) begin
      tb_error($sformatf("%s: bridge %0d offset %03h reads %08h, model %08h", name, bridge,
                         offsets[index], seen[index], value));
    end
  end
  if (wrong) begin
    tb_error($sformatf("%s: bridge %0d uncorrectable %08h correctable %08h pointer %0d header %08h %08h %08h %08h, expected %08h %08h %0d %08h %08h %08h %08h",
                       name, bridge, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5],
                       seen[6], expected[0], expected[1], expected[2], expected[3], expected[4],
                       expected[5], expected[6]));
  end
endtask

task automatic table_settle();
  /*verilator no_inline_task*/
  int unsigned waited;
  wait_cycles(60);
  waited = 0;
  while (!partners_quiet() && waited < TABLE_ACKED) begin
    @(posedge clk);
    waited++;
  end
  waited = 0;
  while (model_env.sb.total_outstanding() != 0 && waited < TABLE_OWED) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(40);
endtask

task automatic table_run(input table_case_t entry);
  /*verilator no_inline_task*/
  int          marks[NUM_PORTS];
  int          answers;
  int          waited;
  string       name;
  gsw_tlp      tlp;
  logic [31:0] log[5];

  tlp  = table_message(entry);
  name = table_name(entry);
  table_read_log(entry.port, log);
  foreach (marks[port]) marks[port] = model_env.egress_log[port].size();
  answers = pme_responder.answers;
  partners[entry.port].send(tlp);
  table_settle();

  // Every downstream partner answers a copied PME_Turn_Off
  if (entry.action == TABLE_COPY && entry.code == CODE_PME_TURN_OFF) begin
    waited = 0;
    while (pme_responder.answers < answers + NUM_DS_PORTS && waited < TABLE_ACKED) begin
      @(posedge clk);
      waited++;
    end
    table_settle();
  end

  table_check_counters(entry, pme_responder.answers - answers, name);
  table_check_delivery(entry, marks, name);
  table_check_reports(entry, marks[0], name);

  // The arrival bridge logs the header of a last-row message unless the error
  // is masked. Its status is clear before each message, so the pointer is free.
  if (table_logged(entry) && !table_masked[entry.port]) begin
    log[0] = {27'h0, POINTER_UR};
    foreach (tlp.hdr[index]) log[1 + index] = tlp.hdr[index];
  end
  table_check_aer(entry.port, table_logged(entry) ? UNC_UNSUPPORTED_ONLY : 32'h0, log, name);
  clear_err_status(entry.port);

  // Nothing at the other bridges in use
  foreach (TABLE_BRIDGES[index]) begin
    logic [31:0] status;
    if (TABLE_BRIDGES[index] == entry.port) continue;
    axi_read(cfg_window(TABLE_BRIDGES[index], CFG_AER_UNC_STS), status);
    if (status != 32'h0) begin
      tb_error($sformatf("%s: uncorrectable status %08h at bridge %0d", name, status,
                         TABLE_BRIDGES[index]));
      clear_err_status(TABLE_BRIDGES[index]);
    end
  end
endtask

// ============================================================================
// Reporting and containment
// ============================================================================
// Command SERR# Enable and Bridge Control SERR# Enable are set with the
// Device Control enables, in every bridge in use
task automatic table_set_reports(input bit [3:0] enables, input int report);
  foreach (TABLE_BRIDGES[index]) begin
    set_reporting(TABLE_BRIDGES[index], enables, 1'b1);
    set_bridge_serr(TABLE_BRIDGES[index], 1'b1);
    table_report[TABLE_BRIDGES[index]] = report;
  end
endtask

// Severity of Unsupported Request, the others at their reset values
task automatic table_set_severity(input bit fatal);
  foreach (TABLE_BRIDGES[index]) begin
    logic [31:0] severity;
    severity = (TABLE_BRIDGES[index] == 0) ? 32'h0006_2010 : 32'h0006_2030;
    if (fatal) severity |= UNC_UNSUPPORTED_ONLY;
    err_cfg_write(TABLE_BRIDGES[index], CFG_AER_UNC_SEV, severity, 4'hF);
  end
endtask

task automatic table_set_mask(input bit masked);
  foreach (TABLE_BRIDGES[index]) begin
    err_cfg_write(TABLE_BRIDGES[index], CFG_AER_UNC_MASK, masked ? UNC_UNSUPPORTED_ONLY : 32'h0,
                  4'hF);
    table_masked[TABLE_BRIDGES[index]] = masked;
  end
endtask

task automatic table_check_contained(input int port, input bit contained, input string step);
  logic [31:0] status;
  logic [31:0] expected;
  axi_read(port_reg(port, 16'h0000), status);
  if (status[9] != contained) begin
    tb_error($sformatf("%s: PORT_STATUS of port %0d %08h, contained %0d expected", step, port,
                       status, contained));
  end
  if (contained && link_disable[port] !== 1'b1) begin
    tb_error($sformatf("%s: link of port %0d not held disabled", step, port));
  end

  // Trigger Status alone, with reason 00 and source ID 0
  expected = {31'h0, contained};
  axi_read(cfg_window(port, CFG_DPC_STS), status);
  if (status != expected) begin
    tb_error($sformatf("%s: DPC status of bridge %0d %08h, expected %08h", step, port, status,
                       expected));
  end
  check_cfg_window(port, CFG_DPC_STS);
endtask

// Containment on fatal errors leaves a non-fatal Unsupported Request to its
// ERR_NONFATAL. On non-fatal errors too, the port is contained and the
// trigger reports by ERR_COR alone.
task automatic table_contain(input int port);
  /*verilator no_inline_task*/
  table_case_t entry;
  bit          ok;
  entry = table_case(port, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR);

  set_dpc(port, 2'b01, 1'b0, 1'b1);
  table_run(entry);
  table_check_contained(port, 1'b0, "fatal trigger only");

  set_dpc(port, 2'b10, 1'b0, 1'b1);
  table_report[port] = int'(CODE_ERR_COR);
  table_run(entry);
  table_check_contained(port, 1'b1, "non-fatal trigger");

  // Release, then the port reports as before
  set_dpc(port, 2'b00, 1'b0, 1'b0);
  release_dpc(port);
  wait_links_active(8'(1 << port), 20000, ok);
  table_check_contained(port, 1'b0, "release");
  table_report[port] = int'(CODE_ERR_NONFATAL);
  table_run(entry);
  table_run(table_case(port, CODE_VENDOR_1, ROUTE_LOCAL, TABLE_OTHER));
endtask

// ============================================================================
// Test
// ============================================================================
// Every row of the message table from port 0 and from ports 2 and 5, each
// message alone, then the error messages and containment of an Unsupported
// Request of the last row
task automatic test_msg_table_ur();
  pme_responder_start();
  irq_bring_up();
  for (int port = 1; port < NUM_PORTS; port++) pme_responder.delay[port] = 10;
  table_start();
  table_fill();
  foreach (table_cases[index]) table_run(table_cases[index]);

  // ACS Upstream Forwarding of bridge 2 sends its own bus and window upward
  set_acs(2, 5'b10000);
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_FORWARD, 0, 0, port_bus(2), 0));
  table_run(table_case(2, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_FORWARD, 0, 0, port_bus(2), 0));
  table_run(table_case(2, UNKNOWN_CODES[0], ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0,
                       window_address(2, 'h3000), 0));
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS));
  table_run(table_case(5, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, port_bus(5)));

  // Bus Master Enable clear in bridges 5 and 0 holds back no message
  err_cfg_write(5, CFG_COMMAND, CMD_NO_MASTER, 4'b0001);
  err_cfg_write(0, CFG_COMMAND, CMD_NO_MASTER, 4'b0001);
  table_run(table_case(5, UNKNOWN_CODES[1], ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0, HOST_MEMORY, 0));
  table_run(table_case(5, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0,
                       window_address(2, 'h1000), 2));
  table_run(table_case(5, CODE_VENDOR_1, ROUTE_BY_ID, TABLE_FORWARD, 0, 0, FOREIGN_BUS, 0));
  table_run(table_case(2, CODE_VENDOR_1, ROUTE_BY_ADDR, TABLE_FORWARD, 0, 0,
                       window_address(2, 'h2000), 0));
  table_run(table_case(5, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0, UPSTREAM_ONLY_MEMORY));
  err_cfg_write(5, CFG_COMMAND, CMD_DEFAULT, 4'b0001);
  err_cfg_write(0, CFG_COMMAND, CMD_DEFAULT, 4'b0001);
  set_acs(2, 5'b00000);

  // Every enable but Unsupported Request Reporting Enable: nothing is sent
  table_set_reports(4'b0111, NO_REPORT);
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(0, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));

  // SERR# Enable and Unsupported Request Reporting Enable: one ERR_NONFATAL,
  // never the ERR_COR of an advisory error
  table_set_reports(4'b1001, int'(CODE_ERR_NONFATAL));
  foreach (TABLE_BRIDGES[index]) err_cfg_write(TABLE_BRIDGES[index], CFG_AER_COR_MASK, 32'h0, 4'hF);
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(2, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_UR));
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0,
                       window_address(2, 'h3000)));
  table_run(table_case(5, UNKNOWN_CODES[0], ROUTE_GATHER, TABLE_UR));
  table_run(table_case(5, CODE_SLOT_POWER, ROUTE_LOCAL, TABLE_UR, 0, 1));
  table_run(table_case(5, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0,
                       UPSTREAM_ONLY_MEMORY));
  table_run(table_case(0, CODE_ERR_COR, ROUTE_TO_RC, TABLE_UR));
  table_run(table_case(0, CODE_PM_PME, ROUTE_TO_RC, TABLE_UR));
  table_run(table_case(0, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_UR));
  table_run(table_case(0, CODE_VENDOR_0, ROUTE_BY_ID, TABLE_UR, 0, 0, INTERNAL_BUS));
  table_run(table_case(0, UNKNOWN_CODES[1], ROUTE_BY_ADDR, TABLE_UR, 0, 0, UNCLAIMED_MEMORY));
  table_run(table_case(2, CODE_ASSERT_INTA, ROUTE_LOCAL, TABLE_DISCARD, 1));
  table_run(table_case(5, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_OTHER));
  table_run(table_case(0, CODE_UNLOCK, ROUTE_BCAST, TABLE_DISCARD, 0, 1));
  table_run(table_case(0, CODE_VENDOR_1, ROUTE_LOCAL, TABLE_OTHER));

  // Severity fatal: ERR_FATAL
  table_set_reports(4'b1001, int'(CODE_ERR_FATAL));
  table_set_severity(1'b1);
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(5, CODE_PME_TURN_OFF, ROUTE_BCAST, TABLE_UR));
  table_run(table_case(0, UNKNOWN_CODES[0], ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(0, CODE_PME_TO_ACK, ROUTE_GATHER, TABLE_UR));
  table_set_severity(1'b0);

  // Masked: the status bit alone, with the pointer and Header Log of the
  // previous error and no message
  table_set_reports(4'b1001, int'(CODE_ERR_NONFATAL));
  table_set_mask(1'b1);
  table_run(table_case(2, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(5, UNKNOWN_CODES[0], ROUTE_GATHER, TABLE_UR));
  table_run(table_case(5, CODE_VENDOR_0, ROUTE_BY_ADDR, TABLE_UR, 0, 0,
                       UPSTREAM_ONLY_MEMORY));
  table_run(table_case(0, CODE_VENDOR_0, ROUTE_LOCAL, TABLE_UR));
  table_run(table_case(0, CODE_PM_PME, ROUTE_TO_RC, TABLE_UR));
  table_set_mask(1'b0);

  table_contain(5);
  model_close();
endtask

// ============================================================================
// Messages by ID against a move of the internal bus
// ============================================================================
localparam bit [7:0]  MOVE_BUS         = 8'h30;
localparam bit [31:0] MOVE_BUS_HOME    = {8'h00, MOVE_BUS, INTERNAL_BUS, UPSTREAM_BUS};
localparam bit [31:0] MOVE_BUS_MOVED   = {8'h00, MOVE_BUS, MOVE_BUS, UPSTREAM_BUS};
localparam int        MOVE_FIRST       = 2;
localparam int        MOVE_LAST        = 16;
localparam int        MOVE_TRIES       = 4;
localparam int        MOVE_FIRST_DELAY = 1;

// Cycles from a detected first beat to the handshake of a write started then
int move_lag;

// Vendor_Defined Type 0 from the host, routed by ID to one bus
function automatic gsw_tlp move_message(input bit [7:0] bus);
  dw_q_t header;
  dw_q_t none;
  header = '{32'h3200_0000, 32'h0010_007E, {bus, 24'h00_0000}, 32'h0000_0000};
  return tlp_raw(header, none);
endfunction

// The message from port 0, and the write of the bus numbers after the given
// number of cycles from its first beat. The cycles between the first beat and
// the handshake, as the model counted them, are returned.
task automatic move_race(input gsw_tlp tlp, input int delay, output longint distance);
  /*verilator no_inline_task*/
  int     mark;
  longint first;
  mark = model_env.ingress_log[0].size();
  fork
    partners[0].send(tlp);
    begin
      do @(posedge clk); while (!(phy_rx[0].valid && phy_rx[0].tlp_start));
      repeat (delay) @(posedge clk);
      err_cfg_write(0, CFG_BUS, MOVE_BUS_MOVED, 4'hF);
    end
  join
  wait_cycles(20);
  distance = -1000;
  if (model_env.ingress_log[0].size() != mark + 1) begin
    tb_error($sformatf("port 0 took %0d TLPs for one message",
                       model_env.ingress_log[0].size() - mark));
    return;
  end
  first    = model_env.ingress_log[0][mark].start_cycle;
  distance = model_env.axi_write_taken - first;
endtask

// One Unsupported Request at bridge 0 with the message's header, one
// ERR_NONFATAL and one count in INT_MSG_DROP, whatever the handshake's distance
task automatic move_check(input gsw_tlp tlp, input int mark, input logic [31:0] drops,
                          input string name);
  logic [31:0] expected[6];
  logic [31:0] seen;
  int          offsets[6];
  offsets  = '{CFG_AER_UNC_STS, CFG_AER_COR_STS, CFG_AER_POINTER, CFG_AER_HEADER,
               CFG_AER_HEADER + 4, CFG_AER_HEADER + 8};
  expected = '{UNC_UNSUPPORTED_ONLY, 32'h0, {27'h0, POINTER_UR}, tlp.hdr[0], tlp.hdr[1],
               tlp.hdr[2]};
  foreach (offsets[index]) begin
    axi_read(cfg_window(0, offsets[index]), seen);
    if (seen != expected[index]) begin
      tb_error($sformatf("%s: bridge 0 offset %03h reads %08h, expected %08h", name,
                         offsets[index], seen, expected[index]));
    end
  end
  axi_read(cfg_window(0, CFG_AER_HEADER + 12), seen);
  if (seen != tlp.hdr[3]) begin
    tb_error($sformatf("%s: bridge 0 Header Log DW 3 %08h, expected %08h", name, seen,
                       tlp.hdr[3]));
  end
  check_err_messages(mark, 0, 0, 0, 1, 0, 0, name);
  check_counter(AXI_INT_MSG_DROP, drops, 1, $sformatf("%s: INT_MSG_DROP", name));
endtask

// Bridge 0 claims buses 2 to 0x30 with 2 as the internal bus. A management
// write moves the internal bus to 0x30 a chosen number of cycles after the
// first beat of a message for bus 2, then for bus 0x30. Routing decides each
// on the old buses, so the first reaches the internal function and the second
// is refused, and either way it is logged once.
task automatic test_msg_id_bus_write();
  bit [7:0]    buses[2];
  int          hits[2][MOVE_FIRST:MOVE_LAST];
  bit          lag_known;

  irq_bring_up();
  err_cfg_write(0, CFG_BUS, MOVE_BUS_HOME, 4'hF);
  set_reporting(0, 4'b1010, 1'b1);
  clear_err_status(0);
  buses     = '{INTERNAL_BUS, MOVE_BUS};
  lag_known = 1'b0;
  move_lag  = 0;

  foreach (buses[variant]) begin
    for (int distance = MOVE_FIRST; distance <= MOVE_LAST; distance++) begin
      hits[variant][distance] = 0;
      for (int attempt = 0; attempt < MOVE_TRIES && hits[variant][distance] == 0; attempt++) begin
        gsw_tlp      tlp;
        int          delay;
        int          mark;
        logic [31:0] drops;
        longint      seen;
        string       name;
        tlp   = move_message(buses[variant]);
        delay = lag_known ? distance - move_lag : MOVE_FIRST_DELAY;
        if (delay < 0) begin
          tb_error($sformatf("a write cannot be handshaken %0d cycles after a first beat",
                             distance));
          break;
        end
        mark = model_env.egress_log[0].size();
        axi_read(AXI_INT_MSG_DROP, drops);
        move_race(tlp, delay, seen);
        if (!lag_known && seen >= 0) begin
          move_lag  = int'(seen) - delay;
          lag_known = 1'b1;
        end
        name = $sformatf("bus %02h, write %0d cycles after the first beat", buses[variant], seen);
        $display("NOTE  %s (aimed at %0d)", name, distance);
        settle(4000);
        move_check(tlp, mark, drops, name);
        if (seen >= MOVE_FIRST && seen <= MOVE_LAST) hits[variant][int'(seen)]++;
        err_cfg_write(0, CFG_BUS, MOVE_BUS_HOME, 4'hF);
        clear_err_status(0);
      end
    end
    for (int distance = MOVE_FIRST; distance <= MOVE_LAST; distance++) begin
      if (hits[variant][distance] == 0) begin
        tb_error($sformatf("bus %02h: no write was handshaken %0d cycles after the first beat",
                           buses[variant], distance));
      end
    end
  end
  model_close();
  check_err_regs(0);
endtask

// ============================================================================
// Surprise removal
// ============================================================================
task automatic test_hp_surprise_removal();
  bit        ok;
  bit [31:0] value;
  int        port;
  port = 4;
  irq_bring_up();
  msi_setup(port, 1'b0);
  hotplug_enable(port, SLOT_EN_PRESENCE | SLOT_EN_DLL | SLOT_EN_HOTPLUG);
  partners[port].release_delay = 300;

  // Traffic into the slot from every port, and the card pulled in the middle
  fork
    random_traffic(400, 30, 8'b1110_1111);
    begin
      wait_cycles(1500);
      phys[port].hold_down = 1'b1;
      slot_presence[port - 1] <= 1'b0;
    end
  join
  irq_settle(2000);
  slot_read(port);
  slot_command(port, SLOT_EN_PRESENCE | SLOT_EN_DLL | SLOT_EN_HOTPLUG | SLOT_IND_OFF |
               SLOT_PCC_OFF);
  irq_settle();
  slot_read(port);
  check_slot_pins("after removal");
  slot_clear(port);
  irq_settle();

  // Card back, powered by software
  set_presence(port, 1'b1);
  phys[port].hold_down = 1'b0;
  irq_settle();
  slot_command(port, SLOT_EN_PRESENCE | SLOT_EN_DLL | SLOT_EN_HOTPLUG | SLOT_IND_OFF);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  check_slot_pins("after reinsertion");
  slot_clear(port);
  irq_settle();
  random_traffic(300, 30);
  irq_settle(2000);

  // Again with containment on fatal errors, Completer Abort and the DPC
  // interrupt, which shares the bridge's MSI with hot-plug
  dpc_control(port, 8'h0D);
  fork
    random_traffic(400, 30, 8'b1110_1111);
    begin
      wait_cycles(1500);
      phys[port].hold_down = 1'b1;
      slot_presence[port - 1] <= 1'b0;
    end
  join
  irq_settle(2000);
  slot_read(port);
  host_cfg_read(port, CFG_DPC_STATUS, value);
  slot_command(port, SLOT_EN_PRESENCE | SLOT_EN_DLL | SLOT_EN_HOTPLUG | SLOT_IND_OFF |
               SLOT_PCC_OFF);
  irq_settle();
  slot_clear(port);
  irq_settle();
  dpc_release(port);
  irq_settle();
  host_cfg_read(port, CFG_DPC_STATUS, value);
  set_presence(port, 1'b1);
  phys[port].hold_down = 1'b0;
  irq_settle();
  slot_command(port, SLOT_EN_PRESENCE | SLOT_EN_DLL | SLOT_EN_HOTPLUG | SLOT_IND_OFF);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  check_slot_pins("after reinsertion from containment");
  slot_clear(port);
  irq_settle();

  // A surprise link-down alone: the DPC interrupt sends the MSI
  slot_command(port, SLOT_EN_PRESENCE | SLOT_EN_HOTPLUG | SLOT_IND_OFF);
  irq_settle();
  slot_clear(port);
  irq_settle();
  phys[port].link_down(300);
  irq_settle(1500);
  host_cfg_read(port, CFG_DPC_STATUS, value);
  msi_read(port);
  dpc_release(port);
  wait_links_active('1, 20000, ok);
  irq_settle();
  slot_read(port);
  slot_clear(port);
  irq_settle();
  random_traffic(300, 30);
  model_close(60000);
endtask

// DPC Control byte: Trigger Enable, Completion Control, Interrupt Enable, ERR_COR Enable
task automatic dpc_control(input int port, input bit [7:0] control);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, CFG_DPC_CONTROL,
               {8'h00, control, 16'h0}, 4'b0100);
endtask

task automatic dpc_release(input int port);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, CFG_DPC_STATUS, 32'h0000_0001,
               4'b0001);
endtask

// ============================================================================
// Random mix with hot-plug events and INTx traffic
// ============================================================================
task automatic irq_random_events(input int count);
  for (int index = 0; index < count; index++) begin
    int port;
    int pick;
    port = 1 + $urandom_range(NUM_DS_PORTS - 1);
    pick = $urandom_range(9);
    if (pick < 3) begin
      press_button(port);
    end else if (pick < 6) begin
      send_intx(port, $urandom_range(3), $urandom_range(1));
    end else if (pick < 8) begin
      slot_clear(port);
    end else if (pick < 9) begin
      set_presence(port, 1'b0);
      wait_cycles(EVENT_GAP);
      set_presence(port, 1'b1);
    end else if ($urandom_range(1) == 0) begin
      slot_read(port);
    end else begin
      // Power fault under traffic, then power restored by command
      pulse_fault(port);
      wait_cycles(EVENT_GAP);
      slot_command(port, SLOT_EN_BUTTON | SLOT_EN_PRESENCE | SLOT_EN_HOTPLUG | SLOT_IND_OFF);
    end
    wait_cycles(EVENT_GAP + $urandom_range(EVENT_GAP));
  end
endtask

task automatic test_random_mix_irq();
  pme_responder_start();
  for (int port = 1; port < NUM_PORTS; port++) begin
    if ($urandom_range(1) == 0) begin
      partners[port].set_credits(0, CLASS_P, 4 + $urandom_range(12), 32 + $urandom_range(64));
      partners[port].release_delay = 20 + $urandom_range(200);
    end
  end
  irq_bring_up();
  for (int port = 1; port < NUM_PORTS; port++) begin
    if ($urandom_range(1) == 0) msi_setup(port, $urandom_range(1));
    hotplug_enable(port, SLOT_EN_BUTTON | SLOT_EN_PRESENCE | SLOT_EN_HOTPLUG);
  end
  // The host sends no traffic of its own, so that its configuration requests
  // keep tags of their own
  fork
    random_traffic(1500, 30, 8'b1111_1110, 6);
    irq_random_events(60);
  join
  turn_off();
  irq_settle(2000);
  for (int port = 1; port < NUM_PORTS; port++) begin
    for (int pin = 0; pin < 4; pin++) send_intx(port, pin, 1'b0);
    slot_read(port);
    msi_read(port);
  end
  model_close(100000);
endtask

// ============================================================================
// INTx messages held on a busy path
// ============================================================================
// Four upstream wires rise and fall again while port 0 has no posted credits.
// The message queue fills, so later Deasserts are held while further wires
// fall. Every change is sent, in order, once credits return.
task automatic test_intx_busy();
  gsw_model_pkg::gsw_ref_tlp found[$];
  bit [7:0] expected[$];
  int       mark;

  upstream_posted_limit();
  irq_bring_up();
  upstream_posted_exhaust();
  mark = model_env.egress_log[0].size();

  // INTA of ports 1 to 4 drives upstream INTA to INTD
  for (int port = 1; port <= 4; port++) begin
    send_intx(port, 0, 1'b1);
    wait_cycles(150);
  end
  for (int port = 1; port <= 4; port++) begin
    send_intx(port, 0, 1'b0);
    wait_cycles(150);
  end
  wait_cycles(250);
  upstream_messages(mark, CODE_ASSERT_INTA, CODE_DEASSERT_INTA + 3, found);
  if (found.size() != 0) begin
    tb_error($sformatf("%0d INTx messages left port 0 without posted credits", found.size()));
  end

  upstream_posted_release();
  irq_settle(1000);
  expected = '{8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27};
  upstream_messages(mark, CODE_ASSERT_INTA, CODE_DEASSERT_INTA + 3, found);
  if (found.size() != expected.size()) begin
    tb_error($sformatf("%0d INTx messages on port 0, expected %0d", found.size(),
                       expected.size()));
  end
  foreach (found[index]) begin
    if (index < expected.size() && found[index].msg_code() != expected[index]) begin
      tb_error($sformatf("INTx message %0d has code %02h, expected %02h", index,
                         found[index].msg_code(), expected[index]));
    end
  end
  model_close();
endtask

// ============================================================================
// MSI held on a busy path
// ============================================================================
// Attention buttons of ports 1 to 4 send MSIs that fill the message queue
// while port 0 has no posted credits. Port 5's MSI is then held, and its
// interrupt level falls and rises again, which sets the Pending Bit. Both of
// port 5's messages leave, in order, once credits return.
task automatic test_msi_busy();
  localparam int HELD = 5;
  gsw_model_pkg::gsw_ref_tlp seen;
  logic [31:0] pending;
  int          mark;
  int          held_msis;

  upstream_posted_limit();
  irq_bring_up();
  for (int port = 1; port <= HELD; port++) begin
    msi_setup(port, 1'b0);
    hotplug_enable(port, SLOT_EN_BUTTON | SLOT_EN_HOTPLUG);
  end
  irq_settle();
  upstream_posted_exhaust();
  mark = model_env.egress_log[0].size();

  for (int port = 1; port < HELD; port++) begin
    press_button(port);
    wait_cycles(100);
  end
  press_button(HELD);
  wait_cycles(100);
  err_cfg_write(HELD, CFG_SLOT_CTL, {STS_BUTTON, 16'h0}, 4'b1100);
  wait_cycles(20);
  press_button(HELD);
  wait_cycles(100);
  axi_read(cfg_window(HELD, CFG_MSI_PENDING), pending);
  if (!pending[0]) begin
    tb_error($sformatf("Pending Bit of bridge %0d reads %08h while its first MSI is held", HELD,
                       pending));
  end
  if (model_env.egress_log[0].size() != mark) begin
    tb_error("a TLP left port 0 without posted credits");
  end

  upstream_posted_release();
  irq_settle(1000);
  axi_read(cfg_window(HELD, CFG_MSI_PENDING), pending);
  if (pending[0]) begin
    tb_error($sformatf("Pending Bit of bridge %0d still set after its MSIs left", HELD));
  end
  held_msis = 0;
  for (int index = mark; index < model_env.egress_log[0].size(); index++) begin
    seen = model_env.egress_log[0][index];
    if (seen.is_posted() && !seen.is_msg() && seen.requester_id() == bridge_id(HELD)) begin
      held_msis++;
    end
  end
  if (held_msis != 2) begin
    tb_error($sformatf("%0d MSIs of bridge %0d, expected 2", held_msis, HELD));
  end
  model_close();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_irq_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hp_slot_events":      `GSW_TEST(test_hp_slot_events())
    "hp_power":            `GSW_TEST(test_hp_power())
    "hp_surprise_removal": `GSW_TEST(test_hp_surprise_removal())
    "msi_mask":            `GSW_TEST(test_msi_mask())
    "intx_swizzle":        `GSW_TEST(test_intx_swizzle())
    "pme_turn_off":        `GSW_TEST(test_pme_turn_off())
    "random_mix_irq":      `GSW_TEST(test_random_mix_irq())
    "msg_table":           `GSW_TEST(test_msg_table())
    "msg_unsupported_log": `GSW_TEST(test_msg_unsupported_log())
    "msg_table_ur":        `GSW_TEST(test_msg_table_ur())
    "msg_id_bus_write":    `GSW_TEST(test_msg_id_bus_write())
    "intx_busy":           `GSW_TEST(test_intx_busy())
    "msi_busy":            `GSW_TEST(test_msi_busy())
    default:               found = 1'b0;
  endcase
endtask

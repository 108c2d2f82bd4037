// ============================================================================
// gsw_tests_config.svh : top-level tests of configuration, routing and management
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Plan of addresses and IDs
// ============================================================================
localparam logic [15:0] AXI_VERSION      = 16'h0004;
localparam logic [15:0] AXI_LINK_SUMMARY = 16'h000C;
localparam logic [15:0] AXI_INT_CFG_CPL  = 16'h0020;

// ============================================================================
// Configuration and enumeration
// ============================================================================
task automatic test_enum_config();
  logic [31:0] value;
  int        offsets[$] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C,
                            'h34, 'h3C, 'h40, 'h80, 'h84, 'h8C, 'h100, 'h104, 'h110, 'h114,
                            'h118, 'h11C, 'h120, 'h124, 'h140, 'h1FC, 'h400, 'hFFC};

  bring_up(8'b0000_1001);
  auto_complete_all(1'b1);

  // Read back every bridge; the completions are checked against the model
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (offsets[index]) begin
      host_cfg_read(port, offsets[index], value);
    end
  end

  // Byte enables, read-only fields and reserved space
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd2, 3'd0, CFG_BRIDGE_CTRL, 32'h00FF_00A5, 4'b0001);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd2, 3'd0, 'h00, 32'hFFFF_FFFF);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd2, 3'd0, 'h200, 32'hFFFF_FFFF);
  host_cfg_raw(1'b1, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, 'h0C, 32'hFFFF_FF40, 4'b0011);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd4, 3'd0, 'h8C, 32'h1234_5678, 4'b0110);
  for (int port = 0; port < NUM_PORTS; port++) begin
    host_cfg_raw(1'b0, port != 0, port == 0 ? UPSTREAM_BUS : INTERNAL_BUS, 5'(port - 1), 3'd0,
                 'h0C, 32'h0);
    host_cfg_raw(1'b0, port != 0, port == 0 ? UPSTREAM_BUS : INTERNAL_BUS, 5'(port - 1), 3'd0,
                 CFG_BRIDGE_CTRL, 32'h0, 4'b0101);
  end
  host_cfg_read(5, 'h8C, value);
  host_cfg_read(3, 'h00, value);

  // Absent functions and devices
  host_cfg_raw(1'b0, 1'b1, INTERNAL_BUS, 5'd7, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b0, 1'b1, INTERNAL_BUS, 5'd1, 3'd1, 'h00, 32'h0);
  host_cfg_raw(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd3, 'h00, 32'h0);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd9, 3'd0, 'h3C, 32'h0);

  // Below the bridges: converted, forwarded, unclaimed
  host_cfg_raw(1'b0, 1'b1, port_bus(2), 5'd0, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b1, 1'b1, port_bus(5), 5'd0, 3'd0, 'h10, 32'hCAFE_0000);
  host_cfg_raw(1'b0, 1'b1, EXTRA_BUS, 5'd0, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b0, 1'b1, 8'h40, 5'd0, 3'd0, 'h00, 32'h0);

  // Configuration requests from below are unsupported
  for (int port = 1; port < NUM_PORTS; port += 3) begin
    partners[port].send(tlp_cfg(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, 'h00, source_rid(port),
                                next_tag(port)));
    partners[port].send(tlp_cfg(1'b1, 1'b1, INTERNAL_BUS, 5'd1, 3'd0, 'h3C, source_rid(port),
                                next_tag(port), 32'h1));
  end

  // Bridge 6 windows closed again: its memory traffic becomes unsupported
  host_cfg_write(6, CFG_MEM_RANGE, 32'h0000_FFF0);
  partners[0].send(make_read(0, 6, 4));
  partners[0].send(make_write(0, 6, 4));
  partners[0].send(make_read(0, 6, 4, 0, 1'b1));
  model_close();

  // Every successful configuration completion is counted once
  axi_read(AXI_INT_CFG_CPL, value);
  if (value != 32'(model_env.model.config_completions)) begin
    tb_error($sformatf("INT_CFG_CPL %0d, the model completed %0d", value,
                       model_env.model.config_completions));
  end
endtask

// ============================================================================
// Memory writes: permutation, many to one, peer to peer
// ============================================================================
task automatic test_mem_write();
  bring_up();
  keep_received(1'b0);

  // Permutations: every port to (p + k) mod 8
  for (int shift = 1; shift < NUM_PORTS; shift++) begin
    for (int burst = 0; burst < 6; burst++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        partners[port].send(make_write(port, (port + shift) % NUM_PORTS, random_length(), 0,
                                       1'($urandom_range(1))));
      end
    end
    wait_cycles(200);
  end

  // Many to one: the host and then a downstream port
  for (int burst = 0; burst < 12; burst++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      partners[port].send(make_write(port, 0, random_length()));
    end
  end
  for (int burst = 0; burst < 12; burst++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != 4) partners[port].send(make_write(port, 4, random_length(), 0, port[0]));
    end
  end

  // Peer to peer among the drives
  for (int count = 0; count < 150; count++) begin
    int source;
    int target;
    source = 1 + $urandom_range(NUM_DS_PORTS - 1);
    target = 1 + $urandom_range(NUM_DS_PORTS - 2);
    if (target >= source) target++;
    partners[source].send(make_write(source, target, random_length(), 0, 1'($urandom_range(1))));
  end
  model_close(60000);
endtask

// ============================================================================
// Memory reads and completions
// ============================================================================
task automatic test_mem_read();
  int peer;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Seed some memory first so completions carry data written through the switch
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[0].send(make_write(0, port, 32));
  end

  // Host reads every drive, drives read the host, drives read each other
  for (int round = 0; round < 10; round++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      partners[0].send(make_read(0, port, random_length(), 0, round[0]));
      partners[port].send(make_read(port, 0, random_length(), 0, round[1]));
      peer = 1 + ((port + round) % NUM_DS_PORTS);
      if (peer == port) peer = 1 + (port % NUM_DS_PORTS);
      partners[port].send(make_read(port, peer, random_length()));
    end
    wait_cycles(100);
  end

  // Partial byte enables and single DWs
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[0].send(tlp_mem_read(target_address(port, 1), 1, HOST_RID, next_tag(0), 0,
                                  4'b0110));
    partners[0].send(tlp_mem_read(target_address(port, 3), 3, HOST_RID, next_tag(0), 0,
                                  4'b1000, 4'b0001));
  end
  model_close(60000);
endtask

// ============================================================================
// Unsupported requests
// ============================================================================
task automatic test_unsupported();
  bit [31:0] ur_before;
  bit [31:0] ur_after;
  bit [31:0] drop_before;
  bit [31:0] drop_after;
  int        ur_expected;
  int        drop_expected;

  bring_up();
  keep_received(1'b0);
  axi_read(AXI_INT_UR_CPL, ur_before);
  axi_read(AXI_INT_P_DROP, drop_before);
  ur_expected   = 0;
  drop_expected = 0;

  // Host to unclaimed memory
  partners[0].send(tlp_mem_read(UNCLAIMED_MEMORY, 8, HOST_RID, next_tag(0)));
  partners[0].send(tlp_mem_read(UNCLAIMED_MEMORY + 64'h10, 1, HOST_RID, next_tag(0), 0, 4'b1100));
  partners[0].send(tlp_mem_read(UNCLAIMED_MEMORY + 64'h24, 6, HOST_RID, next_tag(0), 0, 4'b1110,
                                4'b0011));
  partners[0].send(tlp_mem_write(UNCLAIMED_MEMORY, pattern(8, 32'h5555_0000), HOST_RID,
                                 next_tag(0)));
  ur_expected   += 3;
  drop_expected += 1;

  // Drive to its own window and to the upstream bridge's window
  partners[3].send(make_read(3, 3, 4));
  partners[3].send(make_write(3, 3, 4));
  ur_expected   += 1;
  drop_expected += 1;

  // I/O and AtomicOp
  send_raw(0, {FMT_3DW, TYPE_IO, 24'h00_0001}, {HOST_RID, next_tag(0), 8'h0F}, 32'h0000_1000, 0);
  send_raw(0, {FMT_3DW_DATA, TYPE_IO, 24'h00_0001}, {HOST_RID, next_tag(0), 8'h0F},
           32'h0000_1000, 1);
  send_raw(0, {FMT_3DW_DATA, TYPE_FADD, 24'h00_0002}, {HOST_RID, next_tag(0), 8'hFF},
           port_window(2), 2);
  send_raw(0, {FMT_3DW_DATA, TYPE_CAS, 24'h00_0004}, {HOST_RID, next_tag(0), 8'hFF},
           port_window(2), 4);
  ur_expected += 4;
  settle(4000);

  // Bus master enable of bridge 6 cleared
  host_cfg_write(6, CFG_COMMAND, 32'h0000_0002);
  partners[6].send(make_read(6, 0, 2));
  partners[6].send(make_write(6, 0, 2));
  partners[6].send(make_write(6, 2, 2));
  ur_expected   += 1;
  drop_expected += 2;
  settle(4000);
  wait_partners_idle('1, 4000, idle_reached);
  host_cfg_write(6, CFG_COMMAND, 32'h0000_0006);
  partners[6].send(make_write(6, 0, 2));

  // Messages: by ID, local, and broadcast right behind writes to every drive
  partners[0].send(tlp_message(8'h7F, ROUTE_BY_ID, HOST_RID, 8'h00, {port_bus(2), 24'h0}));
  partners[0].send(tlp_message(8'h50, ROUTE_LOCAL, HOST_RID));
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[0].send(make_write(0, port, 64));
  end
  partners[0].send(tlp_message(8'h19, ROUTE_BCAST, HOST_RID));
  partners[4].send(tlp_message(8'h7E, ROUTE_TO_RC, source_rid(4)));
  model_close();

  axi_read(AXI_INT_UR_CPL, ur_after);
  axi_read(AXI_INT_P_DROP, drop_after);
  if (ur_after - ur_before != 32'(ur_expected)) begin
    tb_error($sformatf("INT_UR_CPL rose by %0d, expected %0d", ur_after - ur_before,
                       ur_expected));
  end
  if (drop_after - drop_before != 32'(drop_expected)) begin
    tb_error($sformatf("INT_POSTED_DROP rose by %0d, expected %0d", drop_after - drop_before,
                       drop_expected));
  end
endtask

// ============================================================================
// Management interface
// ============================================================================
// AXI write into configuration space, told to the model once it has completed
task automatic axi_cfg_write(input int bridge, input int offset, input logic [31:0] data,
                             input logic [3:0] strobe);
  axi_write(cfg_window(bridge, offset), data, strobe);
  model_env.model.bridges[bridge].write(offset / 4, strobe, data);
endtask

task automatic test_axi_access();
  logic [31:0] data;
  logic [1:0]  resp;
  bit          ok;
  int          offsets[12] = '{'h00, 'h04, 'h08, 'h18, 'h20, 'h24, 'h28, 'h2C, 'h34, 'h3C, 'h114,
                               'h120};

  bring_up();

  // Global registers
  axi_read(AXI_ID, data);
  if (data != 32'h4753_5750) tb_error($sformatf("ID %08h", data));
  axi_read(AXI_VERSION, data);
  if (data != 32'h0001_0000) tb_error($sformatf("VERSION %08h", data));
  axi_write(AXI_SCRATCH, 32'hA5A5_5A5A);
  axi_write(AXI_SCRATCH, 32'h0000_C300, 4'b0010);
  axi_read(AXI_SCRATCH, data);
  if (data != 32'hA5A5_C35A) tb_error($sformatf("SCRATCH %08h after a byte write", data));
  axi_read(AXI_LINK_SUMMARY, data);
  if (data != 32'h6666_6666) tb_error($sformatf("LINK_SUMMARY %08h with every link active", data));
  for (int port = 0; port < NUM_PORTS; port++) begin
    axi_read(AXI_PORT_BASE + 16'(port * 'h100), data);
    if ((data & 32'h0000_0137) != 32'h0000_0016) begin
      tb_error($sformatf("PORT_STATUS of port %0d %08h", port, data));
    end
  end

  // Unmapped addresses
  u_axi.read(16'h0400, data, resp, ok);
  if (!ok || resp != 2'b10 || data != 0) begin
    tb_error($sformatf("unmapped read: ok %0b resp %0d data %08h", ok, resp, data));
  end
  u_axi.write(16'h2000, 32'hFFFF_FFFF, 4'hF, resp, ok);
  if (!ok || resp != 2'b10) tb_error($sformatf("unmapped write: ok %0b resp %0d", ok, resp));

  // Configuration space through the window agrees with the TLP view
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    foreach (offsets[index]) begin
      check_cfg_window(bridge, offsets[index]);
    end
  end
  axi_cfg_write(4, 'h3C, 32'h0000_0077, 4'b0001);
  host_cfg_raw(1'b0, 1'b1, INTERNAL_BUS, 5'd3, 3'd0, 'h3C, 32'h0);

  // An AXI write and a configuration write on one register at every relative cycle.
  // They take different bytes, so the outcome does not depend on which lands first.
  for (int delay = 0; delay < 80; delay++) begin
    bit [7:0] line;
    line = 8'(delay + 1);
    fork
      host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd4, 3'd0, 'h3C, {24'h0, line}, 4'b0001);
      begin
        wait_cycles(delay);
        axi_cfg_write(5, 'h3C, {14'h0, 2'(delay), 16'h0}, 4'b0100);
      end
    join
    check_cfg_window(5, 'h3C);
    host_cfg_raw(1'b0, 1'b1, INTERNAL_BUS, 5'd4, 3'd0, 'h3C, 32'h0);
  end

  // Same bytes, clearly ordered: the later write wins
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd5, 3'd0, 'h3C, 32'h0000_0011, 4'b0001);
  axi_cfg_write(5, 'h3C, 32'h0000_0022, 4'b0001);
  check_cfg_window(5, 'h3C);
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd5, 3'd0, 'h3C, 32'h0000_0033, 4'b0001);
  check_cfg_window(5, 'h3C);
  host_cfg_raw(1'b0, 1'b1, INTERNAL_BUS, 5'd4, 3'd0, 'h3C, 32'h0);

  // A window written through AXI routes like one written by TLP
  axi_cfg_write(7, 'h20, mem_range(port_window(7), WINDOW_SIZE), 4'hF);
  partners[0].send(make_write(0, 7, 8));
  model_close();
endtask

// ============================================================================
// VC1 completions and enable
// ============================================================================
// A 512-byte completion on VC1 reaches the host
task automatic test_vc1_cpl512();
  bring_up(8'b0000_0101);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  if (partners[2].init_data[1][int'(CLASS_CPL)] != 32) begin
    tb_error($sformatf("port 2 advertised %0d VC1 completion data credits, expected 32",
                       partners[2].init_data[1][int'(CLASS_CPL)]));
  end
  partners[0].send(make_write(0, 2, 128, 7));
  partners[0].send(make_read(0, 2, 128, 7));
  partners[0].send(make_read(0, 2, 128, 7, 1'b1));
  partners[2].send(make_read(2, 0, 128, 7));
  partners[0].send(make_read(0, 2, 128, 0));
  settle(20000);
  if (count_class(0, CLASS_CPL) < 2) begin
    tb_error("the 512-byte VC1 completions did not reach the host");
  end
  model_close();
endtask

// VC1 enabled on ports 0 and 2 while VC0 traffic runs, then used
task automatic test_vc1_enable_load();
  bit ok;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  random_traffic(250, 20);
  for (int port = 0; port <= 2; port += 2) begin
    host_cfg_write(port, CFG_VC0_CTRL, {24'h0, ~VC1_TCS});
    host_cfg_write(port, CFG_VC1_CTRL, {1'b1, 23'h0, VC1_TCS});
    partners[port].vc1_tc_mask = VC1_TCS;
    partners[port].vc1_enable  = 1'b1;
  end
  random_traffic(150, 20);
  wait_links_active(8'b0000_0101, 20000, ok);
  for (int count = 0; count < 40; count++) begin
    partners[0].send(make_write(0, 2, random_length(), 7));
    partners[2].send(make_write(2, 0, random_length(), 7));
    partners[0].send(make_read(0, 2, random_length(), 7));
  end
  random_traffic(150, 20);
  model_close(100000);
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
// Settings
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
// ACS redirect of requests and completions together
// ============================================================================
// Bridge 2 redirects both. Peer requests and completions without Relaxed
// Ordering go to port 0; a completion with Relaxed Ordering and traffic to
// port 0 keep their routes. With the controls cleared, peer traffic is direct.
task automatic test_acs_redirect_both();
  gsw_tlp tlp;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  set_acs(2, 5'b01100);
  check_cfg_window(2, CFG_ACS_CTL);

  for (int round = 0; round < 2; round++) begin
    partners[2].send(make_write(2, 5, 8));
    partners[2].send(make_read(2, 6, 4));
    partners[2].send(make_write(2, 0, 4));
    partners[2].send(tlp_completion(source_rid(2), STATUS_SC, source_rid(6), 8'h30 + 8'(round),
                                    7'h0, 12'd4, '{32'hC0DE_0031}));
    tlp = tlp_completion(source_rid(2), STATUS_SC, source_rid(4), 8'h40 + 8'(round), 7'h0,
                         12'd4, '{32'hC0DE_0041});
    tlp_set_attr(tlp, 1'b1, 1'b0);
    partners[2].send(tlp);
    partners[5].send(make_write(5, 2, 4));
    settle(20000);
    if (round == 0) set_acs(2, 5'b00000);
  end
  model_close();
  check_err_regs(2);
endtask

// ============================================================================
// AXI responses held by the manager
// ============================================================================
// The manager delays BREADY and RREADY. Held responses must stay stable (the
// AXI model checks it), and every read returns what was written.
task automatic test_axi_stall();
  logic [31:0] value;
  logic [1:0]  resp;
  bit          ok;

  bring_up();
  u_axi.set_delays(6);
  for (int index = 0; index < 24; index++) begin
    axi_write(AXI_SCRATCH, 32'h5A00_0000 + 32'(index * 'h0101));
    axi_read(AXI_SCRATCH, value);
    if (value != 32'h5A00_0000 + 32'(index * 'h0101)) begin
      tb_error($sformatf("SCRATCH reads %08h after writing %08h", value,
                         32'h5A00_0000 + 32'(index * 'h0101)));
    end
    check_cfg_window(index % NUM_PORTS, CFG_BUS);
  end

  // Unmapped address: SLVERR, read data zero
  u_axi.write(16'h0FF0, 32'hFFFF_FFFF, 4'hF, resp, ok);
  if (resp != 2'b10) tb_error($sformatf("write to an unmapped address gave response %0d", resp));
  u_axi.read(16'h0FF0, value, resp, ok);
  if (resp != 2'b10 || value != 32'h0) begin
    tb_error($sformatf("read of an unmapped address gave response %0d, data %08h", resp, value));
  end
  u_axi.set_delays(0);
  model_close();
endtask

// ============================================================================
// Routing corners
// ============================================================================
// Completions and ID-routed messages for the internal bus and for a port's own
// bus range, and memory requests that lose their way to port 0 because the
// upstream bridge's Bus Master Enable is clear or would leave by their own port
task automatic test_route_corners();
  localparam bit [7:0] CODE_VENDOR_0 = 8'h7E;
  gsw_tlp tlp;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Completion and message for the internal bus, from below
  partners[3].send(tlp_completion(source_rid(3), STATUS_SC, {INTERNAL_BUS, 8'h08}, 8'h31,
                                  7'h0, 12'd4, '{32'hC0DE_0003}));
  partners[3].send(tlp_message(CODE_VENDOR_0, ROUTE_BY_ID, source_rid(3), 8'h00,
                               {INTERNAL_BUS, 8'h08, 16'h1AB0}));

  // ID-routed messages into the port's own range, without and with Upstream Forwarding
  partners[7].send(tlp_message(CODE_VENDOR_0, ROUTE_BY_ID, source_rid(7), 8'h00,
                               {EXTRA_BUS, 8'h00, 16'h1AB0}));
  partners[7].send(tlp_message(CODE_VENDOR_0, ROUTE_BY_ID, source_rid(7), 8'h00,
                               {port_bus(7), 8'h00, 16'h1AB0}));
  wait_partners_idle('1, 4000, idle_reached);
  set_acs(7, 5'b10000);
  partners[7].send(tlp_message(CODE_VENDOR_0, ROUTE_BY_ID, source_rid(7), 8'h00,
                               {EXTRA_BUS, 8'h00, 16'h1AB1}));
  partners[7].send(tlp_message(CODE_VENDOR_0, ROUTE_BY_ID, source_rid(7), 8'h00,
                               {port_bus(7), 8'h00, 16'h1AB1}));

  // Requests into the port's own window without Upstream Forwarding
  partners[6].send(make_write(6, 6, 4));
  partners[6].send(make_read(6, 6, 4));
  settle(20000);

  // Upstream bridge without Bus Master Enable: unclaimed and redirected requests
  host_cfg_write(0, CFG_COMMAND, CMD_NO_MASTER);
  set_acs(2, 5'b00100);
  tlp = tlp_mem_write(UNCLAIMED_MEMORY, pattern(4, 32'h7700_0000), source_rid(4), next_tag(4));
  partners[4].send(tlp);
  partners[4].send(tlp_mem_read(UNCLAIMED_MEMORY, 4, source_rid(4), next_tag(4)));
  partners[2].send(make_write(2, 5, 8));
  partners[2].send(make_read(2, 5, 4));
  partners[2].send(make_write(2, 0, 8));
  settle(20000);
  for (int bridge = 2; bridge <= 6; bridge += 2) check_err_regs(bridge);

  // Bus Master Enable back, and the same requests reach port 0
  host_cfg_write(0, CFG_COMMAND, CMD_DEFAULT);
  partners[4].send(tlp_mem_read(UNCLAIMED_MEMORY, 4, source_rid(4), next_tag(4)));
  partners[2].send(make_write(2, 5, 8));
  model_close();
endtask

// ============================================================================
// Counters and COUNTER_CLEAR
// ============================================================================
localparam logic [15:0] PORT_NAK_TX        = 16'h0054;
localparam logic [15:0] PORT_WRITE_WAIT    = 16'h0080;

task automatic expect_counters_zero(input string step);
  for (logic [15:0] addr = AXI_COUNTER_FIRST; addr <= AXI_COUNTER_LAST; addr += 4) begin
    expect_register(addr, 32'h0, $sformatf("internal counter %s", step));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (logic [15:0] offset = PORT_COUNTER_FIRST; offset <= PORT_WRITE_WAIT; offset += 4) begin
      if (offset > PORT_COUNTER_LAST && offset < PORT_STALL_FIRST) continue;
      expect_register(port_register(port, offset), 32'h0,
                      $sformatf("counter of port %0d %s", port, step));
    end
  end
endtask

// A clear in mid-traffic and one at rest, then counts of known traffic
task automatic test_counter_clear();
  bit [31:0] posted_before;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  fork
    reset_load(300, '1);
    begin
      wait_cycles(400);
      axi_write(AXI_COUNTER_CLEAR, 32'h0000_0001);
    end
  join
  settle(20000);
  axi_write(AXI_COUNTER_CLEAR, 32'h0000_0001);
  wait_cycles(10);
  expect_register(AXI_COUNTER_CLEAR, 32'h0, "COUNTER_CLEAR");
  expect_counters_zero("after a clear at rest");

  // Four writes from every port to the next one
  for (int count = 0; count < 4; count++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      partners[port].send(make_write(port, (port + 1) % NUM_PORTS, 1 + $urandom_range(31)));
    end
  end
  settle(20000);
  wait_cycles(20);
  for (int port = 0; port < NUM_PORTS; port++) begin
    expect_register(port_register(port, PORT_TLP_RX), 32'd4, $sformatf("TLP_RX of port %0d", port));
    expect_register(port_register(port, PORT_TLP_TX), 32'd4, $sformatf("TLP_TX of port %0d", port));
    expect_register(port_register(port, PORT_NAK_RX), 32'd0, $sformatf("NAK_RX of port %0d", port));
    expect_register(port_register(port, PORT_NAK_TX), 32'd0, $sformatf("NAK_TX of port %0d", port));
    expect_register(port_register(port, PORT_REPLAY), 32'd0, $sformatf("REPLAY of port %0d", port));
  end

  // One bad LCRC into port 2, one out of port 5, and a posted Unsupported Request
  axi_write(AXI_COUNTER_CLEAR, 32'h0000_0001);
  axi_read(AXI_INT_P_DROP, posted_before);
  phys[2].rx_bad_lcrc = 1;
  partners[2].send(make_write(2, 3, 8));
  phys[5].tx_bad_lcrc = 1;
  partners[4].send(make_write(4, 5, 8));
  partners[6].send(make_write(6, 6, 4));
  settle(20000);
  wait_cycles(20);
  expect_register(port_register(2, PORT_NAK_TX), 32'd1, "NAK_TX of port 2");
  expect_register(port_register(5, PORT_NAK_RX), 32'd1, "NAK_RX of port 5");
  expect_register(port_register(5, PORT_REPLAY), 32'd1, "REPLAY of port 5");
  check_counter(AXI_INT_P_DROP, posted_before, 1, "INT_POSTED_DROP");
  check_port_counters();
  model_close();
endtask

// ============================================================================
// Internal completer under held completion credits
// ============================================================================
// Port 0 holds back completion credits while the host sends configuration
// reads back to back and a locked read that no window claims, and port 3 sends
// unsupported reads, one of them locked. Every completion leaves once the
// credits return.
task automatic test_completer_hold();
  gsw_tlp    tlp;
  bit [31:0] config_before;
  bit [31:0] ur_before;
  int        completions_before;

  partners[0].set_credits(0, CLASS_CPL, 2, 16);
  bring_up();
  keep_received(1'b0);
  axi_read(AXI_INT_CFG_CPL, config_before);
  axi_read(AXI_INT_UR_CPL, ur_before);
  completions_before = count_class(0, CLASS_CPL);
  partners[0].withhold[0][int'(CLASS_CPL)] = 1'b1;

  // Configuration reads of every bridge, back to back
  for (int index = 0; index < 12; index++) begin
    int bridge;
    bridge = index % NUM_PORTS;
    if (bridge == 0) begin
      tlp = tlp_cfg(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, 'h00, HOST_RID, host_tag++);
    end else begin
      tlp = tlp_cfg(1'b0, 1'b1, INTERNAL_BUS, 5'(bridge - 1), 3'd0, 'h00, HOST_RID, host_tag++);
    end
    partners[0].send(tlp);
  end

  // Locked and plain reads that end as Unsupported Requests
  tlp = tlp_mem_read(UNCLAIMED_MEMORY, 2, HOST_RID, host_tag++);
  tlp.hdr[0][28:24] = TYPE_MRDLK;
  partners[0].send(tlp);
  tlp = make_read(3, 3, 2);
  tlp.hdr[0][28:24] = TYPE_MRDLK;
  partners[3].send(tlp);
  for (int count = 0; count < 3; count++) partners[3].send(make_read(3, 3, 4));
  wait_cycles(1500);
  $display("NOTE  %0d completions sent on port 0 while its credits were held",
           count_class(0, CLASS_CPL) - completions_before);
  if (count_class(0, CLASS_CPL) - completions_before > 2) begin
    tb_error($sformatf("%0d completions sent on port 0 with two completion credits",
                       count_class(0, CLASS_CPL) - completions_before));
  end

  partners[0].withhold[0][int'(CLASS_CPL)] = 1'b0;
  partners[0].release_held(0, CLASS_CPL);
  model_close();
  check_counter(AXI_INT_CFG_CPL, config_before, 12, "INT_CFG_CPL");
  check_counter(AXI_INT_UR_CPL, ur_before, 5, "INT_UR_CPL");
  partners[0].rx_q.delete();
endtask

// ============================================================================
// Configuration writes against TLP beats
// ============================================================================
// Bridge 3's memory window grows over the windows of ports 4 to 6, which it
// then claims as the lowest port. TC6 leaves the VC0 map of bridge 2, so a TC6
// TLP into or out of port 2 is malformed. Interrupt Disable of bridge 3 turns
// the INTA wire of its held hot-plug level off and on. Each race starts from a
// quiet switch, so every write takes effect 18 cycles after its beat.
typedef enum int {
  BEAT_WINDOW,
  BEAT_TC_MAP,
  BEAT_INTERRUPT
} beat_write_e;

localparam int          BEAT_KINDS        = 3;
localparam int          BEAT_WINDOW_PORT  = 3;
localparam int          BEAT_WINDOW_SPAN  = 4;
localparam int          BEAT_MAP_PORT     = 2;
localparam int          BEAT_TC           = 6;
localparam bit [31:0]   BEAT_VC0_FULL     = 32'h0000_00FF;
localparam bit [31:0]   BEAT_VC0_NO_TC6   = 32'h0000_00BF;
localparam int          BEAT_IRQ_PORT     = 3;
localparam int          BEAT_TLP_DWS      = 64;
localparam int          BEAT_PASSES       = 4;
localparam int          BEAT_PASS_STEP    = 4;
localparam int          BEAT_EARLIEST     = -26;
localparam int          BEAT_LATEST       = 22;
localparam int          BEAT_DELTA_RANGE  = 40;

// A TLP whose first beat comes this many cycles or more after the write's beat
// at port 0 is handled on the written value, in an idle switch
localparam int          BEAT_NEW_FROM     = 16;

// First and last beats of the racing TLPs, counted by their distance in cycles
// from the last beat of the configuration write
int beat_first_hits[BEAT_KINDS][-BEAT_DELTA_RANGE:BEAT_DELTA_RANGE];
int beat_last_hits[BEAT_KINDS][-BEAT_DELTA_RANGE:BEAT_DELTA_RANGE];

// TLPs whose first beat was handled on the old value and whose last beat came
// after the new one took effect
int beat_straddles[BEAT_KINDS];

// Register value of each kind of write, changed or original
function automatic bit [31:0] beat_value(input beat_write_e kind, input bit changed);
  case (kind)
    BEAT_WINDOW: begin
      return mem_range(port_window(BEAT_WINDOW_PORT),
                       WINDOW_SIZE * (changed ? BEAT_WINDOW_SPAN : 1));
    end
    BEAT_TC_MAP: return changed ? BEAT_VC0_NO_TC6 : BEAT_VC0_FULL;
    default:     return changed ? CMD_INTX_OFF : CMD_DEFAULT;
  endcase
endfunction

function automatic int beat_bridge(input beat_write_e kind);
  case (kind)
    BEAT_WINDOW: return BEAT_WINDOW_PORT;
    BEAT_TC_MAP: return BEAT_MAP_PORT;
    default:     return BEAT_IRQ_PORT;
  endcase
endfunction

function automatic int beat_offset(input beat_write_e kind);
  case (kind)
    BEAT_WINDOW: return CFG_MEM_RANGE;
    BEAT_TC_MAP: return CFG_VC0_CTRL;
    default:     return CFG_COMMAND;
  endcase
endfunction

// Two TLPs race each write, on ports other than port 0
function automatic int beat_source(input beat_write_e kind, input int lane);
  case (kind)
    BEAT_WINDOW: return (lane == 0) ? 1 : 7;
    BEAT_TC_MAP: return (lane == 0) ? BEAT_MAP_PORT : 1;
    default:     return (lane == 0) ? BEAT_IRQ_PORT : 1;
  endcase
endfunction

function automatic gsw_tlp beat_tlp(input beat_write_e kind, input int lane, input int length);
  int source;
  source = beat_source(kind, lane);
  case (kind)
    BEAT_WINDOW: return make_write(source, (lane == 0) ? 6 : 4, length);
    BEAT_TC_MAP: return make_write(source, (lane == 0) ? 0 : BEAT_MAP_PORT, length, BEAT_TC);
    default:     return make_write(source, (lane == 0) ? 0 : BEAT_IRQ_PORT, length);
  endcase
endfunction

// Last configuration write taken on port 0, as seen by the model
function automatic longint beat_write_cycle();
  for (int index = model_env.ingress_log[0].size() - 1; index >= 0; index--) begin
    if (model_env.ingress_log[0][index].is_cfg() && model_env.ingress_log[0][index].has_data())
    begin
      return model_env.ingress_log[0][index].routed_cycle;
    end
  end
  return -1;
endfunction

function automatic void beat_count(input beat_write_e kind, input int source,
                                   input longint write_cycle);
  longint first;
  longint last;
  int     size;
  size = model_env.ingress_log[source].size();
  if (size == 0 || write_cycle < 0) return;
  first = model_env.ingress_log[source][size-1].start_cycle - write_cycle;
  last  = model_env.ingress_log[source][size-1].routed_cycle - write_cycle;
  if (first >= -BEAT_DELTA_RANGE && first <= BEAT_DELTA_RANGE) begin
    beat_first_hits[kind][int'(first)]++;
  end
  if (last >= -BEAT_DELTA_RANGE && last <= BEAT_DELTA_RANGE) begin
    beat_last_hits[kind][int'(last)]++;
  end
  if (first < BEAT_NEW_FROM && last >= BEAT_NEW_FROM) beat_straddles[kind]++;
  $display("NOTE  %s from port %0d: first beat %0d, last beat %0d cycles from the write",
           kind.name(), source, first, last);
endfunction

// One race. A negative offset sends the TLPs that many cycles before the
// write, a positive one after it.
task automatic beat_race(input beat_write_e kind, input bit changed, input int offset,
                         input int length);
  /*verilator no_inline_task*/
  gsw_tlp   request;
  gsw_tlp   reply;
  bit [7:0] tag;
  tag     = host_tag++;
  request = tlp_cfg(1'b1, 1'b1, INTERNAL_BUS, 5'(beat_bridge(kind) - 1), 3'd0,
                    beat_offset(kind), HOST_RID, tag, cfg_wire(beat_value(kind, changed)));

  // Write and TLPs
  if (offset < 0) begin
    for (int lane = 0; lane < 2; lane++) begin
      partners[beat_source(kind, lane)].send(beat_tlp(kind, lane, length));
    end
    wait_cycles(-offset);
    partners[0].send(request);
  end else begin
    partners[0].send(request);
    wait_cycles(offset);
    for (int lane = 0; lane < 2; lane++) begin
      partners[beat_source(kind, lane)].send(beat_tlp(kind, lane, length));
    end
  end

  // Completion, then the beats seen
  wait_cpl(0, HOST_RID, tag, 4000, reply);
  if (reply == null) begin
    tb_error($sformatf("no completion for %s", request.sprint()));
    return;
  end
  settle(4000);
  partners[0].rx_q.delete();
  for (int lane = 0; lane < 2; lane++) begin
    beat_count(kind, beat_source(kind, lane), beat_write_cycle());
  end
endtask

function automatic int beat_hits_below(input beat_write_e kind);
  int count;
  count = 0;
  for (int delta = -BEAT_DELTA_RANGE; delta < 0; delta++) count += beat_first_hits[kind][delta];
  return count;
endfunction

function automatic int beat_hits_above(input beat_write_e kind);
  int count;
  count = 0;
  for (int delta = 1; delta <= BEAT_DELTA_RANGE; delta++) count += beat_first_hits[kind][delta];
  return count;
endfunction

// Each alignment must have been reached, or the sweep proved nothing
task automatic beat_check_hits(input beat_write_e kind);
  int first_needed[$] = '{0, BEAT_NEW_FROM - 1, BEAT_NEW_FROM};
  int last_needed[$] = '{0};
  foreach (first_needed[index]) begin
    if (beat_first_hits[kind][first_needed[index]] == 0) begin
      tb_error($sformatf("%s: no TLP had its first beat %0d cycles after the write", kind.name(),
                         first_needed[index]));
    end
  end
  foreach (last_needed[index]) begin
    if (beat_last_hits[kind][last_needed[index]] == 0) begin
      tb_error($sformatf("%s: no TLP had its last beat %0d cycles after the write", kind.name(),
                         last_needed[index]));
    end
  end
  if (beat_straddles[kind] == 0) begin
    tb_error($sformatf("%s: no TLP started before the write took effect and ended after it",
                       kind.name()));
  end
  $display("NOTE  %s: first beats %0d before, %0d with and %0d after the write", kind.name(),
           beat_hits_below(kind), beat_first_hits[kind][0], beat_hits_above(kind));
endtask

// Sweep
task automatic test_config_write_beats();
  beat_write_e kind;
  bit          changed[BEAT_KINDS];

  irq_bring_up();
  foreach (beat_first_hits[row, delta]) begin
    beat_first_hits[row][delta] = 0;
    beat_last_hits[row][delta]  = 0;
  end
  foreach (beat_straddles[row]) beat_straddles[row] = 0;

  // Bridge 3 holds its hot-plug level, on INTA while MSI is off
  hotplug_enable(BEAT_IRQ_PORT, SLOT_EN_BUTTON | SLOT_EN_HOTPLUG);
  press_button(BEAT_IRQ_PORT);
  irq_settle();

  // Every offset for each kind, the write flipping the register each time,
  // with the TLP half a beat shorter in each pass to move its last beat
  for (int pass = 0; pass < BEAT_PASSES; pass++) begin
    for (int offset = BEAT_EARLIEST; offset <= BEAT_LATEST; offset++) begin
      for (int index = 0; index < BEAT_KINDS; index++) begin
        kind           = beat_write_e'(index);
        changed[index] = !changed[index];
        beat_race(kind, changed[index], offset, BEAT_TLP_DWS - BEAT_PASS_STEP * pass);
      end
    end
  end

  // Original values back
  for (int index = 0; index < BEAT_KINDS; index++) begin
    if (changed[index]) begin
      kind = beat_write_e'(index);
      host_cfg_write(beat_bridge(kind), beat_offset(kind), beat_value(kind, 1'b0));
    end
  end
  for (int index = 0; index < BEAT_KINDS; index++) begin
    beat_check_hits(beat_write_e'(index));
  end
  slot_clear(BEAT_IRQ_PORT);
  irq_settle();
  model_close(60000);
endtask

// ============================================================================
// Configuration decode and Unsupported Request logging
// ============================================================================
localparam int CFG_PCIE_CAP    = 'h40;

// One host request that bridge 0 must answer with UR and log with its header.
// The status registers of bridge 0 are cleared first, so every case takes the
// First Error Pointer afresh.
task automatic cfg_expect_ur(input bit write, input bit type1, input bit [7:0] bus,
                             input bit [4:0] device, input bit [2:0] function_num,
                             input int offset, input bit [31:0] value = 32'h0);
  /*verilator no_inline_task*/
  gsw_tlp      request;
  gsw_tlp      reply;
  logic [31:0] ur_before;
  logic [31:0] data;
  int          model_before;
  string       name;

  clear_err_status(0);
  axi_read(AXI_INT_UR_CPL, ur_before);
  model_before = model_env.model.ur_completions;
  request = tlp_cfg(write, type1, bus, device, function_num, offset, HOST_RID, host_tag++,
                    cfg_wire(value));
  name    = $sformatf("%s bus %0d device %0d function %0d", request.kind_name(), bus, device,
                      function_num);
  partners[0].send(request);
  wait_cpl(0, HOST_RID, request.tag(), 4000, reply);
  settle(4000);
  wait_cycles(20);

  // Completion
  if (reply == null) begin
    tb_error($sformatf("%s: no completion", name));
  end else if (reply.cpl_status() != STATUS_UR || reply.completer_id() != bridge_id(0) ||
               reply.has_data() || reply.byte_count() != 12'd4 || reply.lower_addr() != 7'd0) begin
    tb_error($sformatf("%s: completion %s", name, reply.sprint()));
  end
  if (model_env.model.ur_completions != model_before + 1) begin
    tb_error($sformatf("%s: the model completed %0d with UR", name,
                       model_env.model.ur_completions - model_before));
  end
  check_counter(AXI_INT_UR_CPL, ur_before, 1, $sformatf("%s: INT_UR_CPL", name));

  // Advisory Non-Fatal Unsupported Request at bridge 0
  axi_read(cfg_window(0, CFG_AER_UNC_STS), data);
  if (data != 32'h0010_0000) tb_error($sformatf("%s: uncorrectable status %08h", name, data));
  axi_read(cfg_window(0, CFG_AER_COR_STS), data);
  if (data != 32'h0000_2000) tb_error($sformatf("%s: correctable status %08h", name, data));
  axi_read(cfg_window(0, CFG_AER_POINTER), data);
  if (data[4:0] != 5'd20) tb_error($sformatf("%s: First Error Pointer %0d", name, data[4:0]));
  for (int index = 0; index < 4; index++) begin
    axi_read(cfg_window(0, CFG_AER_HEADER + 4 * index), data);
    if (data != ((index < 3) ? request.hdr[index] : 32'h0)) begin
      tb_error($sformatf("%s: Header Log DW %0d %08h", name, index, data));
    end
  end
  check_err_regs(0);
endtask

// Interrupt Line of every bridge, through the management window
task automatic read_int_lines(output logic [31:0] values[NUM_PORTS]);
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    axi_read(cfg_window(bridge, CFG_BRIDGE_CTRL), values[bridge]);
  end
endtask

task automatic check_ur_total(input logic [31:0] ur_before, input int model_before);
  check_counter(AXI_INT_UR_CPL, ur_before, model_env.model.ur_completions - model_before,
                "INT_UR_CPL over the test");
  for (int bridge = 1; bridge < NUM_PORTS; bridge++) check_err_regs(bridge);
endtask

// Type 1 requests for the secondary bus of every downstream bridge. Only device
// 0 is converted and forwarded. Beyond the secondary bus the request leaves
// unchanged with its device number.
task automatic test_cfg_device_number();
  int          devices[3] = '{1, 3, 31};
  logic [31:0] ur_before;
  int          model_before;

  bring_up();
  auto_complete_all(1'b1);
  axi_read(AXI_INT_UR_CPL, ur_before);
  model_before = model_env.model.ur_completions;

  for (int port = 1; port < NUM_PORTS; port++) begin
    host_cfg_raw(1'b0, 1'b1, port_bus(port), 5'd0, 3'd0, 'h00, 32'h0);
    foreach (devices[index]) begin
      cfg_expect_ur(1'b0, 1'b1, port_bus(port), 5'(devices[index]), 3'd0, 'h00);
    end
  end

  // Writes, another function and the bus behind port 7
  cfg_expect_ur(1'b1, 1'b1, port_bus(2), 5'd3, 3'd0, 'h10, 32'hCAFE_0000);
  cfg_expect_ur(1'b1, 1'b1, port_bus(5), 5'd31, 3'd0, CFG_BRIDGE_CTRL, 32'h0000_005A);
  cfg_expect_ur(1'b0, 1'b1, port_bus(4), 5'd1, 3'd2, 'h00);
  host_cfg_raw(1'b0, 1'b1, EXTRA_BUS, 5'd3, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b1, 1'b1, EXTRA_BUS, 5'd31, 3'd0, 'h10, 32'hCAFE_0000);
  model_close();
  check_ur_total(ur_before, model_before);
endtask

// Absent devices and functions on the internal bus and absent functions of the
// upstream bridge, reads and writes. A write must change no bridge.
task automatic test_cfg_absent_ur_log();
  int          devices[3] = '{7, 20, 31};
  logic [31:0] lines_before[NUM_PORTS];
  logic [31:0] lines_after[NUM_PORTS];
  logic [31:0] ur_before;
  int          model_before;

  bring_up();
  auto_complete_all(1'b1);
  axi_read(AXI_INT_UR_CPL, ur_before);
  model_before = model_env.model.ur_completions;
  read_int_lines(lines_before);

  // Internal bus
  foreach (devices[index]) begin
    cfg_expect_ur(1'b0, 1'b1, INTERNAL_BUS, 5'(devices[index]), 3'd0, 'h00);
  end
  cfg_expect_ur(1'b0, 1'b1, INTERNAL_BUS, 5'd1, 3'd3, 'h00);
  cfg_expect_ur(1'b0, 1'b1, INTERNAL_BUS, 5'd0, 3'd1, CFG_PCIE_CAP);
  cfg_expect_ur(1'b0, 1'b1, INTERNAL_BUS, 5'd6, 3'd7, 'h00);
  cfg_expect_ur(1'b1, 1'b1, INTERNAL_BUS, 5'd9, 3'd0, CFG_BRIDGE_CTRL, 32'h0000_005A);
  cfg_expect_ur(1'b1, 1'b1, INTERNAL_BUS, 5'd2, 3'd4, CFG_BRIDGE_CTRL, 32'h0000_005A);

  // Upstream bridge, functions 1 to 7
  for (int function_num = 1; function_num < 8; function_num++) begin
    cfg_expect_ur(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'(function_num), 'h00);
  end
  cfg_expect_ur(1'b1, 1'b0, UPSTREAM_BUS, 5'd0, 3'd1, CFG_BRIDGE_CTRL, 32'h0000_005A);

  read_int_lines(lines_after);
  for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
    if (lines_after[bridge] != lines_before[bridge]) begin
      tb_error($sformatf("register 3C of bridge %0d went from %08h to %08h", bridge,
                         lines_before[bridge], lines_after[bridge]));
    end
  end

  // With Advisory Non-Fatal unmasked and every enable set, each UR requests
  // ERR_COR and never ERR_NONFATAL
  err_cfg_write(0, CFG_AER_COR_MASK, 32'h0, 4'hF);
  set_reporting(0, 4'b1111, 1'b1);
  cfg_expect_ur(1'b0, 1'b1, INTERNAL_BUS, 5'd20, 3'd0, 'h00);
  cfg_expect_ur(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd5, 'h00);
  model_close();
  check_ur_total(ur_before, model_before);
endtask

// Type 0 requests reach the upstream bridge whatever their bus and device
// numbers, also on the internal bus and on the buses below the switch
task automatic test_cfg_type0_bus();
  bit [7:0]    buses[6] = '{INTERNAL_BUS, port_bus(3), port_bus(7), EXTRA_BUS, 8'h40, 8'hFF};
  int          devices[2] = '{0, 31};
  logic [31:0] lines_before[NUM_PORTS];
  logic [31:0] lines_after[NUM_PORTS];
  logic [31:0] expected;
  logic [31:0] known;
  logic [31:0] ur_before;
  logic [31:0] value;
  int          model_before;
  gsw_tlp      request;
  gsw_tlp      reply;

  bring_up();
  auto_complete_all(1'b1);
  axi_read(AXI_INT_UR_CPL, ur_before);
  model_before = model_env.model.ur_completions;

  foreach (buses[index]) begin
    foreach (devices[slot]) begin
      int device = devices[slot];
      read_int_lines(lines_before);

      // Read of the PCI Express capability
      request = tlp_cfg(1'b0, 1'b0, buses[index], 5'(device), 3'd0, CFG_PCIE_CAP, HOST_RID,
                        host_tag++);
      partners[0].send(request);
      wait_cpl(0, HOST_RID, request.tag(), 4000, reply);
      model_env.model.bridges[0].read(CFG_PCIE_CAP / 4, expected, known);
      if (reply == null) begin
        tb_error($sformatf("no completion for %s", request.sprint()));
      end else if (reply.cpl_status() != STATUS_SC || reply.completer_id() != bridge_id(0) ||
                   !reply.has_data() ||
                   ((cfg_wire(reply.payload[0]) ^ expected) & known) != 0) begin
        tb_error($sformatf("%s answered by %s, bridge 0 holds %08h", request.sprint(),
                           reply.sprint(), expected));
      end

      // Interrupt Line written through the same bus and device
      value = {24'h0, 8'h5A ^ buses[index] ^ 8'(device)};
      host_cfg_raw(1'b1, 1'b0, buses[index], 5'(device), 3'd0, CFG_BRIDGE_CTRL, value, 4'b0001);
      host_cfg_raw(1'b0, 1'b0, buses[index], 5'(device), 3'd0, CFG_BRIDGE_CTRL, 32'h0);
      read_int_lines(lines_after);
      if (lines_after[0][7:0] != value[7:0]) begin
        tb_error($sformatf("bus %0d device %0d: Interrupt Line of bridge 0 reads %02h, wrote %02h",
                           buses[index], device, lines_after[0][7:0], value[7:0]));
      end
      for (int bridge = 1; bridge < NUM_PORTS; bridge++) begin
        if (lines_after[bridge] != lines_before[bridge]) begin
          tb_error($sformatf("bus %0d device %0d: register 3C of bridge %0d went from %08h to %08h",
                             buses[index], device, bridge, lines_before[bridge],
                             lines_after[bridge]));
        end
      end
      check_cfg_window(0, CFG_BRIDGE_CTRL);
    end
  end
  model_close();
  check_ur_total(ur_before, model_before);
  check_err_regs(0);
endtask

// Bridges whose secondary bus number is not above their primary bus number
// claim no bus, so configuration requests for their buses are unsupported
task automatic test_cfg_bus_unclaimed();
  logic [31:0] ur_before;
  int          model_before;

  bring_up();
  auto_complete_all(1'b1);
  axi_read(AXI_INT_UR_CPL, ur_before);
  model_before = model_env.model.ur_completions;

  // Secondary equal to primary on bridge 4, below it on bridge 7
  host_cfg_write(4, CFG_BUS, {8'h00, port_bus(4), port_bus(4), port_bus(4)});
  host_cfg_write(7, CFG_BUS, {8'h00, EXTRA_BUS, port_bus(7), EXTRA_BUS});
  cfg_expect_ur(1'b0, 1'b1, port_bus(4), 5'd0, 3'd0, 'h00);
  cfg_expect_ur(1'b1, 1'b1, port_bus(4), 5'd0, 3'd0, 'h10, 32'hCAFE_0000);
  cfg_expect_ur(1'b0, 1'b1, port_bus(7), 5'd0, 3'd0, 'h00);
  cfg_expect_ur(1'b0, 1'b1, EXTRA_BUS, 5'd0, 3'd0, 'h00);

  // Bus numbers restored
  host_cfg_write(4, CFG_BUS, {8'h00, port_bus(4), port_bus(4), INTERNAL_BUS});
  host_cfg_write(7, CFG_BUS, {8'h00, EXTRA_BUS, port_bus(7), INTERNAL_BUS});
  host_cfg_raw(1'b0, 1'b1, port_bus(4), 5'd0, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b0, 1'b1, port_bus(7), 5'd0, 3'd0, 'h00, 32'h0);
  host_cfg_raw(1'b0, 1'b1, EXTRA_BUS, 5'd0, 3'd0, 'h00, 32'h0);
  model_close();
  check_ur_total(ur_before, model_before);
endtask

// ============================================================================
// Switch completions on VC1
// ============================================================================
localparam bit [7:0] CPL_VC1_TCS       = 8'h02;
localparam int       CPL_VC1_WAIT      = 1500;
localparam int       CPL_VC1_PORT      = 3;
localparam int       CPL_VC1_CONTAINED = 5;

// TC1 on VC1 at a port. The partner advertises one VC1 completion header
// credit and keeps every credit that it frees until the test returns it.
task automatic map_tc1_vc1(input int port);
  partners[port].set_credits(1, CLASS_CPL, 1, 0);
  partners[port].withhold[1][int'(CLASS_CPL)] = 1'b1;
  host_cfg_write(port, CFG_VC0_CTRL, {24'h0, ~CPL_VC1_TCS});
  host_cfg_write(port, CFG_VC1_CTRL, {1'b1, 23'h0, CPL_VC1_TCS});
  partners[port].vc1_tc_mask = CPL_VC1_TCS;
  partners[port].vc1_enable  = 1'b1;
endtask

function automatic int completions_with_tc(input int port, input int first, input int tc);
  int count;
  count = 0;
  for (int index = first; index < model_env.egress_log[port].size(); index++) begin
    if (model_env.egress_log[port][index].is_cpl() && model_env.egress_log[port][index].tc() == tc) begin
      count++;
    end
  end
  return count;
endfunction

task automatic expect_tc_completions(input int port, input int first, input int tc0, input int tc1,
                                     input string step);
  int seen_tc0;
  int seen_tc1;
  wait_cycles(CPL_VC1_WAIT);
  seen_tc0 = completions_with_tc(port, first, 0);
  seen_tc1 = completions_with_tc(port, first, 1);
  $display("NOTE  port %0d, %s: %0d TC0 and %0d TC1 completions", port, step, seen_tc0, seen_tc1);
  if (seen_tc0 != tc0 || seen_tc1 != tc1) begin
    tb_error($sformatf("port %0d, %s: %0d TC0 and %0d TC1 completions, expected %0d and %0d", port,
                       step, seen_tc0, seen_tc1, tc0, tc1));
  end
endtask

// Three TC1 completions against one VC1 credit: one leaves, and each of the
// others waits for a credit that the partner returns
task automatic drain_vc1_credits(input int port, input int first, input int tc0, input string step);
  expect_tc_completions(port, first, tc0, 1, {step, ", credits held"});
  partners[port].release_held(1, CLASS_CPL);
  expect_tc_completions(port, first, tc0, 2, {step, ", one credit returned"});
  partners[port].withhold[1][int'(CLASS_CPL)] = 1'b0;
  partners[port].release_held(1, CLASS_CPL);
  expect_tc_completions(port, first, tc0, 3, {step, ", credits returned"});
  partners[port].withhold[1][int'(CLASS_CPL)] = 1'b1;
endtask

// TC0 and TC1 requests in the order TC0, TC1, TC0, TC1, TC1, so that no TC0
// completion queues behind a TC1 completion that waits for credits
task automatic send_tc_mix(input int port, input gsw_tlp requests[5]);
  foreach (requests[index]) begin
    requests[index].hdr[0][22:20] = (index == 0 || index == 2) ? 3'd0 : 3'd1;
    partners[port].send(requests[index]);
  end
endtask

task automatic test_cpl_vc1_credit();
  bit     ok;
  int     mark;
  gsw_tlp requests[5];

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  map_tc1_vc1(0);
  map_tc1_vc1(CPL_VC1_PORT);
  wait_links_active(8'(1 | (1 << CPL_VC1_PORT)), 20000, ok);

  // Port 0: UR for reads that no window claims and for an absent function
  mark = model_env.egress_log[0].size();
  foreach (requests[index]) begin
    requests[index] = tlp_mem_read(UNCLAIMED_MEMORY + 64'(index * 64), 1, HOST_RID, next_tag(0));
  end
  requests[2] = tlp_cfg(1'b0, 1'b0, UPSTREAM_BUS, 5'd0, 3'd1, 0, HOST_RID, next_tag(0));
  send_tc_mix(0, requests);
  drain_vc1_credits(0, mark, 2, "UR from port 0");

  // Port p: UR for its own window and a configuration read, CA for a source
  // validation failure
  set_acs(CPL_VC1_PORT, 5'b00001);
  mark = model_env.egress_log[CPL_VC1_PORT].size();
  requests[0] = make_read(CPL_VC1_PORT, CPL_VC1_PORT, 1);
  requests[1] = make_read(CPL_VC1_PORT, CPL_VC1_PORT, 1);
  requests[2] = tlp_cfg(1'b0, 1'b0, port_bus(CPL_VC1_PORT), 5'd0, 3'd0, 0,
                        source_rid(CPL_VC1_PORT), next_tag(CPL_VC1_PORT));
  requests[3] = make_read(CPL_VC1_PORT, 0, 1);
  requests[3].hdr[1][31:24] = FOREIGN_BUS;
  requests[4] = make_read(CPL_VC1_PORT, CPL_VC1_PORT, 1);
  send_tc_mix(CPL_VC1_PORT, requests);
  drain_vc1_credits(CPL_VC1_PORT, mark, 2, "UR and CA from below");
  set_acs(CPL_VC1_PORT, 5'b00000);

  // Flushed requests: a contained port with DPC Completion Control set
  set_dpc(CPL_VC1_CONTAINED, 2'b01, 1'b1);
  partners[CPL_VC1_CONTAINED].send(bad_length_write(CPL_VC1_CONTAINED, 0));
  settle_errors();
  if (!model_env.model.contained[CPL_VC1_CONTAINED]) begin
    tb_error($sformatf("port %0d: the model saw no containment", CPL_VC1_CONTAINED));
  end
  mark = model_env.egress_log[0].size();
  foreach (requests[index]) requests[index] = make_read(0, CPL_VC1_CONTAINED, 1);
  send_tc_mix(0, requests);
  drain_vc1_credits(0, mark, 2, "flushed from port 0");
  mark = model_env.egress_log[CPL_VC1_PORT].size();
  foreach (requests[index]) requests[index] = make_read(CPL_VC1_PORT, CPL_VC1_CONTAINED, 1);
  send_tc_mix(CPL_VC1_PORT, requests);
  drain_vc1_credits(CPL_VC1_PORT, mark, 2, "flushed from below");

  // Release, then traffic on VC1 again
  release_dpc(CPL_VC1_CONTAINED);
  wait_links_active(8'(1 << CPL_VC1_CONTAINED), 20000, ok);
  partners[0].withhold[1][int'(CLASS_CPL)]            = 1'b0;
  partners[CPL_VC1_PORT].withhold[1][int'(CLASS_CPL)] = 1'b0;
  partners[0].send(make_read(0, CPL_VC1_PORT, 4, 1));
  partners[CPL_VC1_PORT].send(make_read(CPL_VC1_PORT, 0, 4, 1));
  model_close();
  check_err_regs(0);
  check_err_regs(CPL_VC1_PORT);
  check_err_counter(AXI_INT_CA_CPL, delivered_with_status(STATUS_CA), "INT_CA_CPL");
  check_err_counter(AXI_INT_UR_CPL, delivered_with_status(STATUS_UR), "INT_UR_CPL");
endtask

// ============================================================================
// Link counters of received and transmitted TLPs
// ============================================================================
localparam int          LINK_COUNTERS   = 7;
localparam int          COUNT_TLP_RX    = 0;
localparam int          COUNT_TLP_TX    = 1;
localparam int          COUNT_BYTES_RX  = 2;
localparam int          COUNT_BYTES_TX  = 3;
localparam int          COUNT_NAK_RX    = 4;
localparam int          COUNT_NAK_TX    = 5;
localparam int          COUNT_REPLAY    = 6;
localparam int unsigned STAND_STILL     = 2000;

bit [31:0] link_start[NUM_PORTS][LINK_COUNTERS];
int        link_expect[NUM_PORTS][LINK_COUNTERS];
int        link_nullified_mark[NUM_PORTS];

function automatic string link_counter_name(input int index);
  case (index)
    COUNT_TLP_RX:   return "TLP_RX";
    COUNT_TLP_TX:   return "TLP_TX";
    COUNT_BYTES_RX: return "BYTES_RX";
    COUNT_BYTES_TX: return "BYTES_TX";
    COUNT_NAK_RX:   return "NAK_RX";
    COUNT_NAK_TX:   return "NAK_TX";
    default:        return "REPLAY";
  endcase
endfunction

// Bytes between the sequence number and the LCRC
function automatic int tlp_bytes(input gsw_tlp tlp);
  dw_q_t dws;
  tlp.to_dws(dws);
  return 4 * dws.size();
endfunction

// Nullified sends seen by the partner since first
function automatic int nullified_sends(input int port, input int first);
  int beats;
  for (int index = first; index < partners[port].nullified_frames.size(); index++) begin
    beats = (partners[port].nullified_frames[index].size() + 7) / 8;
    $display("NOTE  port %0d: nullified send of %0d DWs in %0d beats", port,
             partners[port].nullified_frames[index].size(), beats);
  end
  return partners[port].nullified_frames.size() - first;
endfunction

function automatic void expect_received(input int port, input gsw_tlp tlp);
  link_expect[port][COUNT_TLP_RX]   += 1;
  link_expect[port][COUNT_BYTES_RX] += tlp_bytes(tlp);
endfunction

function automatic void expect_sent(input int port, input gsw_tlp tlp);
  link_expect[port][COUNT_TLP_TX]   += 1;
  link_expect[port][COUNT_BYTES_TX] += tlp_bytes(tlp);
endfunction

// Sent by the partner of source, counted there, and counted at target when
// the switch forwards it
function automatic void send_counted(input int source, input int target, input gsw_tlp tlp,
                                     input bit forwarded = 1'b1);
  partners[source].send(tlp);
  expect_received(source, tlp);
  if (forwarded) expect_sent(target, tlp);
endfunction

// Every link counter of every port read, with a rise of zero expected
task automatic link_counts_open();
  /*verilator no_inline_task*/
  logic [31:0] value;
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].keep_nullified = 1'b1;
    link_nullified_mark[port]     = partners[port].nullified_frames.size();
    for (int index = 0; index < LINK_COUNTERS; index++) begin
      axi_read(port_register(port, PORT_TLP_RX + 16'(4 * index)), value);
      link_start[port][index]  = value;
      link_expect[port][index] = 0;
    end
  end
endtask

// Each rise against its expectation
task automatic link_counts_close(input string label);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit [31:0]   rise;
  string       line;
  string       detail;
  bit          listed;
  int          nullified;
  for (int port = 0; port < NUM_PORTS; port++) begin
    nullified = nullified_sends(port, link_nullified_mark[port]);
    line   = "";
    listed = 1'b0;
    for (int index = 0; index < LINK_COUNTERS; index++) begin
      axi_read(port_register(port, PORT_TLP_RX + 16'(4 * index)), value);
      rise = value - link_start[port][index];
      if (rise != 0 || link_expect[port][index] != 0) listed = 1'b1;
      line = {line, $sformatf(" %s +%0d", link_counter_name(index), rise)};
      if (rise != 32'(link_expect[port][index])) begin
        detail = "";
        if ((index == COUNT_TLP_TX || index == COUNT_BYTES_TX) && nullified != 0) begin
          detail = $sformatf(", with %0d nullified sends on the link", nullified);
        end
        tb_error($sformatf("%s: %s of port %0d rose by %0d, expected %0d%s", label,
                           link_counter_name(index), port, rise, link_expect[port][index],
                           detail));
      end
    end
    if (listed) $display("NOTE  %s: port %0d%s", label, port, line);
  end
endtask

task automatic link_settle();
  /*verilator no_inline_task*/
  settle(40000);
  wait_cycles(40);
endtask

// Writes from port 3 to port 0 back to back on a full-rate link, one of them
// with a bad LCRC
task automatic back_to_back_round(input int lengths[4], input int bad, input string label);
  /*verilator no_inline_task*/
  link_counts_open();
  phys[3].rx_lcrc_pick.push_back(phys[3].rx_tlps + longint'(bad));
  foreach (lengths[index]) send_counted(3, 0, make_write(3, 0, lengths[index]));
  link_expect[3][COUNT_NAK_TX] = 1;
  link_settle();
  link_counts_close(label);
endtask

// A write nullified by the PHY on its one beat, so the partner takes it as
// sent. A write behind it opens a sequence gap and a Nak, and without one the
// partner's replay timer resends it.
task automatic one_beat_nullify(input int length, input bit follow, input string label);
  /*verilator no_inline_task*/
  link_counts_open();
  phys[3].rx_nullify = 1;
  send_counted(3, 0, make_write(3, 0, length));
  if (follow) begin
    send_counted(3, 0, make_write(3, 0, 8));
    link_expect[3][COUNT_NAK_TX] = 1;
  end
  link_settle();
  if (phys[3].rx_nullify != 0) tb_error($sformatf("%s: the PHY nullified no TLP", label));
  link_counts_close(label);
endtask

// ============================================================================
// Receive counters
// ============================================================================
task automatic test_counter_rx_rules();
  gsw_tlp          tlp;
  dw_q_t           header;
  dw_q_t           data;
  int              limit;
  int              still;
  longint unsigned replays;
  longint unsigned delivered;

  // Port 7 takes four posted headers and returns none until the last case
  partners[7].set_credits(0, CLASS_P, 4, 64);
  partners[7].withhold[0][int'(CLASS_P)] = 1'b1;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Malformed: a Length of 9 over 8 DWs, and 129 DWs
  link_counts_open();
  send_counted(3, 0, bad_length_write(3, 0), 1'b0);
  send_counted(3, 0, make_write(3, 0, 129), 1'b0);
  link_settle();
  link_counts_close("malformed writes");

  // A prefix ahead of a write with a 3-DW header, malformed as well
  link_counts_open();
  header = '{32'h9000_0000, 32'h4000_0002, {source_rid(3), 16'hC3FF}, HOST_MEMORY[31:0]};
  data   = '{32'hD3D3_0001, 32'hD3D3_0002};
  send_counted(3, 0, tlp_raw(header, data), 1'b0);
  link_settle();
  link_counts_close("prefixed write");

  // Digests and 4-DW headers, forwarded to port 0 with their bytes
  link_counts_open();
  send_counted(3, 0, with_digest(make_write(3, 0, 8), 32'hEC30_0001));
  send_counted(3, 0, with_digest(make_write(3, 0, 16, 0, 1'b1), 32'hEC30_0002));
  send_counted(3, 0, make_write(3, 0, 1, 0, 1'b1));
  send_counted(3, 0, make_write(3, 0, 64, 0, 1'b1));
  link_settle();
  link_counts_close("digests and 4-DW headers");

  // A bad LCRC in the sixth write of port 5 while port 2 streams to port 6
  link_counts_open();
  phys[5].rx_lcrc_pick.push_back(phys[5].rx_tlps + 5);
  for (int index = 0; index < 12; index++) begin
    tlp = make_write(5, 1, random_length());
    if (index >= 5 && index <= 7) begin
      $display("NOTE  port 5 write %0d: %0d bytes", index, tlp_bytes(tlp));
    end
    send_counted(5, 1, tlp);
    send_counted(2, 6, make_write(2, 6, random_length()));
  end
  link_expect[5][COUNT_NAK_TX] = 1;
  link_settle();
  if (phys[5].rx_lcrc_pick.size() != 0) tb_error("port 5: the PHY corrupted no TLP");
  link_counts_close("bad LCRC on port 5 in mid-traffic");

  // Back to back on a full-rate link: a bad one between good ones
  phys[3].set_rate(1'b1);
  back_to_back_round('{1, 1, 1, 1}, 1, "one-beat writes, the second bad");
  back_to_back_round('{24, 3, 24, 3}, 1, "one-beat bad write between long ones");
  back_to_back_round('{3, 24, 1, 1}, 1, "long bad write, a one-beat write in the next beat");
  one_beat_nullify(1, 1'b1, "one-DW write nullified, a write in the next beat");
  phys[3].set_rate(1'b0);

  // Nullified on one beat
  one_beat_nullify(3, 1'b1, "full beat nullified, a write behind it");
  one_beat_nullify(1, 1'b1, "one-DW write nullified, a write behind it");
  one_beat_nullify(1, 1'b0, "one-DW write nullified alone");

  // The partner ignores Acks, so the writes accepted in the replay after the
  // Nak come again as duplicates on its replay timer
  link_counts_open();
  replays                    = partners[3].replays;
  partners[3].drop_acks      = 1'b1;
  partners[3].replay_timeout = 800;
  phys[3].rx_lcrc_pick.push_back(phys[3].rx_tlps + 1);
  for (int index = 0; index < 4; index++) send_counted(3, 0, make_write(3, 0, 1 + 5 * index));
  repeat (20000) begin
    if (partners[3].replays >= replays + 2) break;
    @(posedge clk);
  end
  partners[3].drop_acks = 1'b0;
  link_expect[3][COUNT_NAK_TX] = 1;
  link_settle();
  partners[3].replay_timeout = 3000;
  $display("NOTE  port 3 partner: %0d replays", partners[3].replays - replays);
  if (partners[3].replays - replays < 2) tb_error("port 3: no replay after the Nak's replay");
  link_counts_close("duplicates after a Nak-driven replay");

  // Port 3 fills its header partition behind port 7 until its posted header
  // limit stands still, then sends one write beyond it
  for (int index = 0; index < 300; index++) partners[3].send(make_write(3, 7, 1));
  still = 0;
  limit = partners[3].cl_hdr[0][int'(CLASS_P)];
  repeat (60000) begin
    @(posedge clk);
    if (partners[3].cl_hdr[0][int'(CLASS_P)] != limit ||
        partners[3].credits_ok(0, int'(CLASS_P), 1)) begin
      limit = partners[3].cl_hdr[0][int'(CLASS_P)];
      still = 0;
    end else if (++still >= STAND_STILL) begin
      break;
    end
  end
  if (still < STAND_STILL) tb_error("the posted header limit of port 3 never stood still");
  partners[3].tx_q.delete();
  wait_cycles(200);
  link_counts_open();
  tlp = make_write(3, 0, 64);
  tlp.tx_ignore_credits = 1'b1;
  model_env.overflow_headers[3] = '{tlp.hdr[0], tlp.hdr[1]};
  partners[3].send(tlp);
  expect_received(3, tlp);
  wait_cycles(STAND_STILL);
  link_counts_close("write beyond the advertised credits");

  // Port 7 then sends every held write once
  link_counts_open();
  delivered = partners[7].rx_tlps;
  partners[7].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[7].release_held(0, CLASS_P);
  link_settle();
  delivered = partners[7].rx_tlps - delivered;
  link_expect[7][COUNT_TLP_TX]   = int'(delivered);
  link_expect[7][COUNT_BYTES_TX] = 16 * int'(delivered);
  link_counts_close("held writes drained to port 7");
  model_close(200000);
endtask

// ============================================================================
// Transmit counters
// ============================================================================
task automatic test_counter_tx_rules();
  gsw_tlp          tlp;
  gsw_tlp          message;
  bit [31:0]       value;
  longint unsigned seen;
  longint unsigned nullified;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Sent once: writes, a read and a configuration read converted to Type 0,
  // with the partner's completions back to port 0
  link_counts_open();
  send_counted(3, 5, make_write(3, 5, 1));
  send_counted(3, 5, make_write(3, 5, 64, 0, 1'b1));
  send_counted(3, 5, with_digest(make_write(3, 5, 8), 32'hEC50_0001));
  tlp = make_read(0, 5, 8);
  send_counted(0, 5, tlp);
  link_expect[5][COUNT_TLP_RX]   += 1;
  link_expect[5][COUNT_BYTES_RX] += 12 + 4 * 8;
  link_expect[0][COUNT_TLP_TX]   += 1;
  link_expect[0][COUNT_BYTES_TX] += 12 + 4 * 8;
  host_cfg_raw(1'b0, 1'b1, port_bus(5), 5'd0, 3'd0, CFG_COMMAND, 32'h0);
  link_expect[0][COUNT_TLP_RX]   += 1;
  link_expect[0][COUNT_BYTES_RX] += 12;
  link_expect[5][COUNT_TLP_TX]   += 1;
  link_expect[5][COUNT_BYTES_TX] += 12;
  link_expect[5][COUNT_TLP_RX]   += 1;
  link_expect[5][COUNT_BYTES_RX] += 16;
  link_expect[0][COUNT_TLP_TX]   += 1;
  link_expect[0][COUNT_BYTES_TX] += 16;
  link_settle();
  link_counts_close("TLPs sent once");

  // The partner of port 5 gets the write with a bad LCRC and sends a Nak.
  // The replay counts in REPLAY alone.
  link_counts_open();
  seen = partners[5].rx_tlps + partners[5].rx_bad_lcrc + partners[5].rx_duplicates;
  phys[5].tx_bad_lcrc = 1;
  send_counted(3, 5, make_write(3, 5, 32));
  link_expect[5][COUNT_NAK_RX]   = 1;
  link_expect[5][COUNT_REPLAY]   = 1;
  link_settle();
  $display("NOTE  port 5 partner: %0d sends of one write of %0d bytes",
           partners[5].rx_tlps + partners[5].rx_bad_lcrc + partners[5].rx_duplicates - seen,
           12 + 4 * 32);
  link_counts_close("replay after a Nak");

  // The partner of port 5 holds its Acks until the switch's replay timer has
  // resent the write, which counts in REPLAY alone
  link_counts_open();
  seen = partners[5].rx_duplicates;
  partners[5].mute_acks = 1'b1;
  send_counted(3, 5, make_write(3, 5, 16));
  repeat (20000) begin
    if (partners[5].rx_duplicates != seen) break;
    @(posedge clk);
  end
  partners[5].mute_acks = 1'b0;
  if (partners[5].rx_duplicates == seen) tb_error("port 5: the switch replayed nothing");
  link_expect[5][COUNT_REPLAY]   = 1;
  link_settle();
  $display("NOTE  port 5 partner: %0d duplicates of one write of %0d bytes",
           partners[5].rx_duplicates - seen, 12 + 4 * 16);
  link_counts_close("replay after a replay timer expiry");

  // A write from a slow ingress cut through to port 4 fails its LCRC there,
  // and its copy is nullified and never resent. The partner's good replay
  // follows as a new TLP.
  link_counts_open();
  nullified                = partners[4].rx_nullified;
  partners[1].tlp_beat_gap = 3;
  phys[1].rx_lcrc_pick.push_back(phys[1].rx_tlps);
  send_counted(1, 4, make_write(1, 4, 128));
  link_expect[1][COUNT_NAK_TX]   = 1;
  link_settle();
  partners[1].tlp_beat_gap = 0;
  $display("NOTE  port 4 partner: %0d nullified copies", partners[4].rx_nullified - nullified);
  if (partners[4].rx_nullified == nullified) tb_error("port 4: no cut-through copy was nullified");
  link_counts_close("cut-through copy of a write with a bad LCRC");

  // A write that pauses in mid-payload underruns at port 5 and is resent.
  // Only the resend counts.
  link_counts_open();
  nullified                = partners[5].rx_nullified;
  partners[3].tlp_beat_gap = 3;
  send_counted(3, 5, make_write(3, 5, 128));
  link_settle();
  partners[3].tlp_beat_gap = 0;
  $display("NOTE  port 5 partner: %0d nullified copies", partners[5].rx_nullified - nullified);
  if (partners[5].rx_nullified == nullified) tb_error("port 5: no copy underran");
  link_counts_close("underrun and resend");

  // The internal function: completions of configuration requests and a UR
  // completion, then vendor-defined broadcasts copied to ports 1 to 7
  link_counts_open();
  host_cfg_read(3, CFG_COMMAND, value);
  link_expect[0][COUNT_TLP_RX]   += 1;
  link_expect[0][COUNT_BYTES_RX] += 12;
  link_expect[0][COUNT_TLP_TX]   += 1;
  link_expect[0][COUNT_BYTES_TX] += 16;
  host_cfg_write(3, CFG_COMMAND, value);
  link_expect[0][COUNT_TLP_RX]   += 1;
  link_expect[0][COUNT_BYTES_RX] += 16;
  link_expect[0][COUNT_TLP_TX]   += 1;
  link_expect[0][COUNT_BYTES_TX] += 12;
  partners[3].send(tlp_cfg(1'b0, 1'b0, port_bus(3), 5'd0, 3'd0, 0, source_rid(3), next_tag(3)));
  link_expect[3][COUNT_TLP_RX]   += 1;
  link_expect[3][COUNT_BYTES_RX] += 12;
  link_expect[3][COUNT_TLP_TX]   += 1;
  link_expect[3][COUNT_BYTES_TX] += 12;
  message = tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h00, 32'h0000_1AF4);
  partners[0].send(message);
  expect_received(0, message);
  for (int port = 1; port < NUM_PORTS; port++) expect_sent(port, message);
  message = with_digest(tlp_message(CODE_VENDOR_1, ROUTE_BCAST, HOST_RID, 8'h01,
                                    32'h0000_1AF4), 32'hEC0B_0001);
  partners[0].send(message);
  expect_received(0, message);
  for (int port = 1; port < NUM_PORTS; port++) expect_sent(port, message);
  link_settle();
  link_counts_close("TLPs of the internal function");
  model_close();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_config_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "enum_config":        `GSW_TEST(test_enum_config())
    "mem_write":          `GSW_TEST(test_mem_write())
    "mem_read":           `GSW_TEST(test_mem_read())
    "unsupported":        `GSW_TEST(test_unsupported())
    "axi_access":         `GSW_TEST(test_axi_access())
    "vc1_cpl512":         `GSW_TEST(test_vc1_cpl512())
    "vc1_enable_load":    `GSW_TEST(test_vc1_enable_load())
    "acs_checks":         `GSW_TEST(test_acs_checks())
    "ecrc_digest":        `GSW_TEST(test_ecrc_digest())
    "vc_negotiation":     `GSW_TEST(test_vc_negotiation())
    "vc_tc_map":          `GSW_TEST(test_vc_tc_map())
    "acs_ctl_writes":     `GSW_TEST(test_acs_ctl_writes())
    "route_corners":      `GSW_TEST(test_route_corners())
    "counter_clear":      `GSW_TEST(test_counter_clear())
    "completer_hold":     `GSW_TEST(test_completer_hold())
    "acs_redirect_both":  `GSW_TEST(test_acs_redirect_both())
    "axi_stall":          `GSW_TEST(test_axi_stall())
    "config_write_beats": `GSW_TEST(test_config_write_beats())
    "cfg_device_number":  `GSW_TEST(test_cfg_device_number())
    "cfg_absent_ur_log":  `GSW_TEST(test_cfg_absent_ur_log())
    "cfg_type0_bus":      `GSW_TEST(test_cfg_type0_bus())
    "cfg_bus_unclaimed":  `GSW_TEST(test_cfg_bus_unclaimed())
    "cpl_vc1_credit":     `GSW_TEST(test_cpl_vc1_credit())
    "counter_rx_rules":   `GSW_TEST(test_counter_rx_rules())
    "counter_tx_rules":   `GSW_TEST(test_counter_tx_rules())
    default:              found = 1'b0;
  endcase
endtask

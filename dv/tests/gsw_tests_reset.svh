// ============================================================================
// gsw_tests_reset.svh : top-level tests of resets and link events
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Reset in mid-traffic, with an access in the first cycle after it
// ============================================================================
task automatic test_reset_traffic();
  logic [31:0] data;
  logic [1:0]  resp;
  bit          ok;
  bit          read_done;

  bring_up();
  keep_received(1'b0);
  random_traffic(300, 0);
  wait_cycles(150);

  // Core reset with traffic in flight; nothing owed survives it
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].tx_q.delete();
  end
  wait_cycles(20);
  model_env.reset();
  model_errors_counted = 0;
  @(negedge clk);
  rst_n = 1'b1;

  // Read presented in the first cycle after reset ends
  read_done = 1'b0;
  fork
    begin
      u_axi.read(AXI_ID, data, resp, ok);
      read_done = 1'b1;
    end
  join_none
  wait_cycles(200);
  if (!read_done || !ok || resp != 2'b00 || data != 32'h4753_5750) begin
    tb_error($sformatf("ID read after reset: done %0b ok %0b resp %0d data %08h", read_done, ok,
                       resp, data));
  end

  // Everything comes back and works again
  wait_links_active(1, 20000, ok);
  enumerate_full();
  auto_complete_all(1'b1);
  random_traffic(300, 20);
  model_close(60000);
endtask

// ============================================================================
// Upstream link-down
// ============================================================================
// Upstream link-down: the switch disables the downstream links, the partners reset,
// and everything comes back to DL_Active
task automatic test_upstream_linkdown();
  bit ok;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  random_traffic(200, 20);

  // Traffic drains first, so that every TLP has one predicted outcome
  settle(40000);
  for (int port = 0; port < NUM_PORTS; port++) begin
    model_env.link_disable_seen[port] = 1'b0;
  end

  phys[0].link_down(400);
  wait_cycles(1000);
  for (int port = 1; port < NUM_PORTS; port++) begin
    if (!model_env.link_disable_seen[port]) begin
      tb_error($sformatf("link_disable_o of port %0d never asserted after upstream link-down",
                         port));
    end
    if (phys[port].link_drops == 0) begin
      tb_error($sformatf("the link of port %0d never went down", port));
    end
  end
  if (model_env.link_disable_seen[0]) tb_error("link_disable_o of port 0 asserted");

  wait_links_active('1, 40000, ok);
  if (!ok) return;
  enumerate_full();
  random_traffic(300, 20);
  model_close(60000);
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
// Queued TLPs at a link that falls and returns at once
// ============================================================================
// Writes and reads from two sources, every source keeping them in order
task automatic queue_pairs(input int target, input int source_a, input int source_b,
                           input int count, input int write_dw, input int read_dw);
  for (int index = 0; index < count; index++) begin
    partners[source_a].send(make_write(source_a, target, write_dw));
    partners[source_a].send(make_read(source_a, target, read_dw));
    partners[source_b].send(make_write(source_b, target, write_dw));
    partners[source_b].send(make_read(source_b, target, read_dw));
  end
endtask

task automatic wait_queued(input int port, input int minimum);
  bit ok;
  wait_partners_idle('1, 40000, ok);
  wait_cycles(2000);
  $display("NOTE  port %0d: %0d TLPs owed when its link falls", port,
           model_env.sb.outstanding(port));
  if (model_env.sb.outstanding(port) < minimum) begin
    tb_error($sformatf("port %0d: only %0d TLPs queued, at least %0d expected", port,
                       model_env.sb.outstanding(port), minimum));
  end
endtask

// LinkUp low for two cycles and high again at once, so the link returns while the
// flush is still going on in a slow design
task automatic quick_relink(input int port);
  int unsigned delay;
  delay                = phys[port].up_delay;
  phys[port].up_delay  = 1;
  phys[port].link_down(2);
  wait_cycles(8);
  phys[port].up_delay  = delay;
endtask

// A downstream port whose partner holds back posted credits, with writes and reads
// queued for it from port 0 and a peer
task automatic relink_downstream(input int port, input int peer);
  logic [31:0] posted_before;
  logic [31:0] ur_before;
  int          mark_host;
  int          mark_peer;
  int          drops_before;
  int          cut_before;
  int          drops;
  int          cut;
  int          urs;
  bit          ok;

  partners[port].withhold[0][int'(CLASS_P)] = 1'b1;
  queue_pairs(port, 0, peer, 20, 16, 8);
  wait_queued(port, 40);

  axi_read(port_reg(port, PORT_POSTED_DROP), posted_before);
  axi_read(AXI_INT_UR_CPL, ur_before);
  mark_host    = model_env.egress_log[0].size();
  mark_peer    = model_env.egress_log[peer].size();
  drops_before = model_env.sb.egress_drops(port, gsw_model_pkg::DROP_PORT_POSTED);
  cut_before   = model_env.sb.egress_drops(port, gsw_model_pkg::DROP_PORT_POSTED, 1'b1);

  // The returning link gets its credits back as usual
  tb_note($sformatf("port %0d: link down and up with %0d TLPs owed", port,
                    model_env.sb.outstanding(port)));
  partners[port].withhold[0][int'(CLASS_P)] = 1'b0;
  quick_relink(port);
  wait_links_active(8'(1 << port), 20000, ok);
  if (!ok) return;
  tb_note($sformatf("port %0d: link active again", port));

  // New traffic reaches the port after the relink
  queue_pairs(port, 0, peer, 8, 16, 8);
  model_close(60000);

  // Every queued write is counted at the port, every queued read answered with UR
  drops = model_env.sb.egress_drops(port, gsw_model_pkg::DROP_PORT_POSTED) - drops_before;
  cut   = model_env.sb.egress_drops(port, gsw_model_pkg::DROP_PORT_POSTED, 1'b1) - cut_before;
  urs   = status_since(0, mark_host, STATUS_UR) + status_since(peer, mark_peer, STATUS_UR);
  if (drops == 0) tb_error($sformatf("port %0d: no queued write was dropped", port));
  if (urs == 0) tb_error($sformatf("port %0d: no queued read was answered with UR", port));
  check_counter_rise(port_reg(port, PORT_POSTED_DROP), posted_before, drops, cut,
                     $sformatf("POSTED_DROP of port %0d", port));
  check_counter_rise(AXI_INT_UR_CPL, ur_before, urs, 0, "INT_UR_CPL");
endtask

// Port 0 with completions and writes queued for it; its link-down also takes the
// downstream links down and resets the bridges
task automatic relink_upstream(input int peer_a, input int peer_b);
  logic [31:0] posted_before;
  logic [31:0] cpl_before;
  int          posted_drops[2];
  int          posted_cut[2];
  int          cpl_drops[2];
  int          cpl_cut[2];
  bit          ok;

  partners[0].withhold[0][int'(CLASS_P)]   = 1'b1;
  partners[0].withhold[0][int'(CLASS_CPL)] = 1'b1;
  for (int index = 0; index < 16; index++) begin
    partners[0].send(make_read(0, (index % 2 == 0) ? peer_a : peer_b, 8));
  end
  queue_pairs(0, peer_a, peer_b, 12, 16, 4);
  wait_queued(0, 30);

  axi_read(port_reg(0, PORT_POSTED_DROP), posted_before);
  axi_read(port_reg(0, PORT_CPL_DROP), cpl_before);
  posted_drops[0] = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[0]   = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_POSTED, 1'b1);
  cpl_drops[0]    = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[0]      = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_CPL, 1'b1);

  tb_note($sformatf("port 0: link down and up with %0d TLPs owed", model_env.sb.outstanding(0)));
  partners[0].withhold[0][int'(CLASS_P)]   = 1'b0;
  partners[0].withhold[0][int'(CLASS_CPL)] = 1'b0;
  for (int port = 0; port < NUM_PORTS; port++) partners[port].tx_q.delete();
  quick_relink(0);
  wait_links_active('1, 40000, ok);
  if (!ok) return;
  tb_note("port 0: every link active again");

  // Completions taken by the host before the link-down must not answer the new reads
  partners[0].rx_q.delete();
  enumerate_full();
  auto_complete_all(1'b1);
  queue_pairs(0, peer_a, peer_b, 8, 16, 4);
  for (int index = 0; index < 8; index++) begin
    partners[0].send(make_write(0, (index % 2 == 0) ? peer_a : peer_b, 16));
    partners[0].send(make_read(0, (index % 2 == 0) ? peer_a : peer_b, 8));
  end
  model_close(60000);

  posted_drops[1] = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[1]   = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_POSTED, 1'b1);
  cpl_drops[1]    = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[1]      = model_env.sb.egress_drops(0, gsw_model_pkg::DROP_PORT_CPL, 1'b1);
  if (cpl_drops[1] == cpl_drops[0]) tb_error("port 0: no queued completion was dropped");
  check_counter_rise(port_reg(0, PORT_POSTED_DROP), posted_before,
                     posted_drops[1] - posted_drops[0], posted_cut[1] - posted_cut[0],
                     "POSTED_DROP of port 0");
  check_counter_rise(port_reg(0, PORT_CPL_DROP), cpl_before, cpl_drops[1] - cpl_drops[0],
                     cpl_cut[1] - cpl_cut[0], "CPL_DROP of port 0");
endtask

task automatic test_relink_queued();
  partners[3].set_credits(0, CLASS_P, 8, 64);
  partners[0].set_credits(0, CLASS_P, 8, 64);
  partners[0].set_credits(0, CLASS_CPL, 8, 64);
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  relink_downstream(3, 6);
  relink_upstream(2, 5);
  check_credits_restored();
endtask

// ============================================================================
// Registers and settings
// ============================================================================
localparam logic [15:0] PORT_VC_ARB        = 16'h0004;

localparam int        CFG_LINK_CTL     = 'h50;
localparam bit [31:0] LINK_CTL_DISABLE = 32'h0000_0010;
localparam bit [15:0] SLOT_IND_SET     = 16'h0240;

// ============================================================================
// Outputs in reset
// ============================================================================
// While reset is asserted, and on the two edges after its release, every
// output of the switch holds its reset value.
bit          reset_watch;
int unsigned reset_edges_after = 2;

always @(posedge clk) begin
  bit in_window;
  in_window = 1'b0;
  if (reset_watch) begin
    if (rst_n === 1'b0) begin
      reset_edges_after = 0;
      in_window         = 1'b1;
    end else if (reset_edges_after < 2) begin
      reset_edges_after++;
      in_window = 1'b1;
    end
  end
  if (in_window) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (phy_tx[port].valid !== 1'b0) begin
        tb_error($sformatf("port %0d transmit beat valid at the end of reset", port));
      end
    end
    if (retrain_req !== '0 || link_disable !== '0) begin
      tb_error($sformatf("retrain_req_o %b, link_disable_o %b at the end of reset", retrain_req,
                         link_disable));
    end
    if (slot_power_en !== '0 || slot_attn_ind !== '1 || slot_power_ind !== '1) begin
      tb_error($sformatf("slot outputs %b %b %b at the end of reset", slot_power_en,
                         slot_attn_ind, slot_power_ind));
    end
    if ({bvalid, rvalid} !== 2'b00) begin
      tb_error("AXI response valid at the end of reset");
    end
  end
end

// ============================================================================
// Core reset with an access in each cycle after it
// ============================================================================
// Four core resets in mid-traffic. After reset k an AXI write and read are
// presented k cycles after rst_ni rises, so the last two fall in and after
// the first cycle in which the logic is out of reset.
task automatic test_reset_first_access();
  logic [31:0] id_value;
  logic [1:0]  write_resp;
  logic [1:0]  read_resp;
  bit          write_ok;
  bit          read_ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int delay = 0; delay < 4; delay++) begin
    // Registers away from their reset values, then traffic
    axi_write(AXI_SCRATCH, 32'hA5A5_0000 + 32'(delay));
    axi_write(AXI_REPLAY_LIMIT, 32'h0000_0190);
    axi_write(AXI_PORT_BASE + 16'h0300 + PORT_ARB, 32'h2222_2222);
    axi_write(AXI_PORT_BASE + 16'h0500 + PORT_VC_ARB, 32'h0000_3201);
    slot_command(2, SLOT_IND_SET);
    wait_cycles(50);
    reset_load(200, '1);
    wait_cycles($urandom_range(120));

    // Core reset with traffic in flight
    #(HALF_PERIOD / 2);
    rst_n       = 1'b0;
    reset_watch = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      partners[port].tx_q.delete();
      partners[port].rx_q.delete();
    end
    wait_cycles(20);
    model_env.reset();
    model_errors_counted = 0;
    @(negedge clk);
    rst_n = 1'b1;

    // The access, delay edges after the release, beside the host's first
    // configuration request, which leaves as soon as the link of port 0 allows
    write_ok = 1'b0;
    read_ok  = 1'b0;
    fork
      begin
        fork
          begin
            repeat (delay) @(posedge clk);
            u_axi.write(AXI_SCRATCH, 32'h5A5A_0000 + 32'(delay), 4'hF, write_resp, write_ok);
          end
          begin
            repeat (delay) @(posedge clk);
            u_axi.read(AXI_ID, id_value, read_resp, read_ok);
          end
        join
        reset_watch = 1'b0;
        if (!write_ok || write_resp != 2'b00) begin
          tb_error($sformatf("SCRATCH write %0d edges after reset: ok %0b resp %0d", delay,
                             write_ok, write_resp));
        end
        if (!read_ok || read_resp != 2'b00 || id_value != 32'h4753_5750) begin
          tb_error($sformatf("ID read %0d edges after reset: ok %0b resp %0d data %08h", delay,
                             read_ok, read_resp, id_value));
        end

        // Written value kept, everything else back at reset. The configuration
        // requests count in INT_CFG_CPL and at port 0 meanwhile.
        expect_register(AXI_SCRATCH, 32'h5A5A_0000 + 32'(delay), "SCRATCH");
        expect_register(AXI_REPLAY_LIMIT, 32'h0000_012C, "REPLAY_LIMIT");
        expect_register(AXI_PORT_BASE + 16'h0300 + PORT_ARB, 32'h1111_1111,
                        "PORT_ARB of port 3");
        expect_register(AXI_PORT_BASE + 16'h0500 + PORT_VC_ARB, 32'h0000_1100,
                        "VC_ARB of port 5");
        for (logic [15:0] addr = AXI_COUNTER_FIRST + 4; addr <= AXI_COUNTER_LAST; addr += 4) begin
          expect_register(addr, 32'h0, "internal counter");
        end
        for (int port = 1; port < NUM_PORTS; port += 3) begin
          for (logic [15:0] offset = PORT_COUNTER_FIRST; offset <= PORT_COUNTER_LAST;
               offset += 4) begin
            expect_register(AXI_PORT_BASE + 16'(port * 'h100) + offset, 32'h0,
                            $sformatf("counter of port %0d", port));
          end
        end
      end
      enumerate_full();
    join
    if (error_count != 0) return;

    // Slot indicators back at their reset values
    check_slot_pins($sformatf("after reset %0d", delay));
  end

  reset_load(300, '1);
  model_close(60000);
endtask

// ============================================================================
// Secondary Bus Reset of a downstream bridge
// ============================================================================
// Bridge 4 is reset while every other port sends it writes. The port's own
// partner stays quiet until the reset ends, then sends first thing.
task automatic test_sbr_downstream();
  localparam int PORT = 4;
  bit        ok;
  bit [31:0] value;

  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].release_delay = 50 + $urandom_range(200);
  end
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int round = 0; round < 2; round++) begin
    fork
      reset_load(500, ~8'(1 << PORT), PORT);
      begin
        wait_cycles(600 + $urandom_range(400));
        secondary_reset(PORT, 1'b1);
        wait_cycles(400);
        if (link_disable[PORT] !== 1'b1) tb_error("link of port 4 not held in Secondary Bus Reset");
        if (partners[PORT].active()) tb_error("port 4 still active in Secondary Bus Reset");

        // First TLPs of the partner once its link returns
        partners[PORT].send(make_write(PORT, 0, 8));
        partners[PORT].send(make_read(PORT, 2, 4));
        partners[PORT].send(make_write(PORT, 6, 16));
        wait_cycles(200);
        secondary_reset(PORT, 1'b0);

        // The bridge keeps its own settings through its Secondary Bus Reset
        host_cfg_read(PORT, CFG_BUS, value);
        host_cfg_read(PORT, CFG_MEM_RANGE, value);
        wait_links_active('1, 20000, ok);
      end
    join
    settle(20000);
  end

  reset_load(300, '1);
  model_close(60000);
endtask

// ============================================================================
// Secondary Bus Reset of the upstream bridge
// ============================================================================
// Bridges 1 to 7 are reset while writes from port 0 wait in their queues
// behind slow credit returns. Writes to them during the reset are lost, and
// the first configuration write after it takes effect.
task automatic test_sbr_upstream();
  bit          ok;
  bit [31:0]   value;
  logic [1:0]  resp;
  bit          write_ok;

  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].set_credits(0, CLASS_P, 4 + $urandom_range(4), 64);
    partners[port].release_delay = 200 + $urandom_range(200);
  end
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int round = 0; round < 2; round++) begin
    reset_load(200, '1);
    wait_partners_idle(8'b1111_1110, 20000, ok);
    reset_load(40, 8'b0000_0001);
    wait_partners_idle(8'b0000_0001, 20000, ok);

    // Reset with those writes still queued for the downstream ports
    secondary_reset(0, 1'b1);
    wait_cycles(400);
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (link_disable[port] !== 1'b1) begin
        tb_error($sformatf("link of port %0d not held in Secondary Bus Reset of bridge 0", port));
      end
    end

    // Writes to a bridge held in reset are lost, by TLP and through the window
    host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'd2, 3'd0, CFG_COMMAND, 32'h0000_0006);
    host_cfg_read(3, CFG_COMMAND, value);
    u_axi.write(cfg_window(5, CFG_COMMAND), 32'h0000_0006, 4'hF, resp, write_ok);
    check_cfg_window(5, CFG_COMMAND);
    check_cfg_window(5, CFG_BUS);

    // Writes from the host meanwhile find no window
    reset_load(20, 8'b0000_0001);

    // Released; the first write to a downstream bridge takes effect
    for (int port = 1; port < NUM_PORTS; port++) begin
      partners[port].send(tlp_message(CODE_ASSERT_INTA + 8'(port % 4), ROUTE_LOCAL,
                                      source_rid(port)));
    end
    secondary_reset(0, 1'b0);
    host_cfg_write(3, CFG_BUS, {8'h00, port_bus(3), port_bus(3), INTERNAL_BUS});
    host_cfg_read(3, CFG_BUS, value);
    enumerate_full();
    wait_links_active('1, 20000, ok);
    if (!ok) return;
    settle(20000);

    // Wire p mod 4 of port p drives upstream INTB or INTD (3.12.6)
    if (upstream_count(CODE_ASSERT_INTA + 8'd1) != round + 1 ||
        upstream_count(CODE_ASSERT_INTA + 8'd3) != round + 1) begin
      tb_error($sformatf("%0d Assert_INTB and %0d Assert_INTD after %0d resets",
                         upstream_count(CODE_ASSERT_INTA + 8'd1),
                         upstream_count(CODE_ASSERT_INTA + 8'd3), round + 1));
    end
    for (int port = 1; port < NUM_PORTS; port++) begin
      send_intx(port, port % 4, 1'b0);
    end
    settle(20000);
    partners[0].rx_q.delete();
  end

  reset_load(300, '1);
  model_close(60000);
endtask

// ============================================================================
// Link Disable of a downstream bridge
// ============================================================================
// Bridge 5 disables its link in mid-traffic from every port, port 5
// included. TLPs that partner 5 still holds leave first once the link returns,
// and the disabled link logs no Surprise Down.
task automatic test_link_disable_traffic();
  localparam int PORT = 5;
  bit        ok;
  bit [31:0] value;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  for (int round = 0; round < 2; round++) begin
    fork
      reset_load(500, '1);
      begin
        wait_cycles(500 + $urandom_range(400));
        host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(PORT - 1), 3'd0, CFG_LINK_CTL,
                     LINK_CTL_DISABLE, 4'b0001);
        wait_cycles(300);
        if (link_disable[PORT] !== 1'b1) tb_error("link of port 5 not held by Link Disable");
        if (partners[PORT].active()) tb_error("port 5 still active with Link Disable set");
        host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(PORT - 1), 3'd0, CFG_LINK_CTL, 32'h0,
                     4'b0001);
        wait_links_active('1, 20000, ok);
      end
    join
    settle(20000);
  end
  host_cfg_read(PORT, CFG_AER_UNC_STS, value);

  reset_load(300, '1);
  model_close(60000);
endtask

// ============================================================================
// Switch-generated TLPs at a port that leaves DL_Active
// ============================================================================
// Seven ERR_COR wait for port 0, whose partner holds back posted credits, when
// its link falls. Three UR completions wait for port 5, whose partner holds
// back completion credits, when its link falls. All are dropped and counted.
task automatic test_switch_tlp_drops();
  localparam logic [15:0] AXI_INT_CPL_DROP = 16'h002C;
  localparam logic [15:0] AXI_INT_UP_DROP  = 16'h0050;
  localparam int          REQUESTER        = 5;
  bit        ok;
  bit [31:0] up_before;
  bit [31:0] cpl_before;
  bit [31:0] ur_before;
  gsw_tlp    stray;
  dw_q_t     no_data;

  partners[0].set_credits(0, CLASS_P, 2, 64);
  partners[REQUESTER].set_credits(0, CLASS_CPL, 2, 0);
  bring_up();
  keep_received(1'b0);
  for (int bridge = 1; bridge < NUM_PORTS; bridge++) begin
    set_reporting(bridge, 4'b0001, 1'b0);
  end
  axi_read(AXI_INT_UP_DROP, up_before);
  axi_read(AXI_INT_CPL_DROP, cpl_before);
  axi_read(AXI_INT_UR_CPL, ur_before);

  // Posted credits of port 0 used up and held
  partners[0].withhold[0][int'(CLASS_P)] = 1'b1;
  partners[3].send(make_write(3, 0, 4));
  partners[3].send(make_write(3, 0, 4));
  wait_cycles(600);

  // One Bad TLP, and so one ERR_COR, at each downstream bridge
  for (int port = 1; port < NUM_PORTS; port++) begin
    phys[port].rx_bad_lcrc = 1;
    partners[port].send(make_write(port, (port % NUM_DS_PORTS) + 1, 4));
  end
  wait_cycles(EVENT_GAP);
  if (upstream_count(8'h30) != 0) tb_error("ERR_COR sent without posted credits at port 0");

  // Upstream link-down with the seven messages waiting
  partners[0].withhold[0][int'(CLASS_P)] = 1'b0;
  phys[0].link_down(400);
  wait_cycles(1000);
  check_counter(AXI_INT_UP_DROP, up_before, NUM_DS_PORTS, "INT_UP_DROP");
  wait_links_active('1, 40000, ok);
  if (!ok) return;
  partners[0].rx_q.delete();
  enumerate_full();
  auto_complete_all(1'b1);

  // Completion credits of port 5 used up and held, then three unsupported reads
  partners[REQUESTER].withhold[0][int'(CLASS_CPL)] = 1'b1;
  partners[REQUESTER].send(make_read(REQUESTER, 0, 4));
  partners[REQUESTER].send(make_read(REQUESTER, 0, 4));
  wait_cycles(600);
  for (int count = 0; count < 3; count++) begin
    partners[REQUESTER].send(make_read(REQUESTER, REQUESTER, 4));
  end

  // A completion from the host that no bridge claims
  stray = tlp_completion(HOST_RID, STATUS_SC, 16'h6000, 8'h11, 7'h0, 12'd4, no_data);
  partners[0].send(stray);
  wait_cycles(EVENT_GAP);
  partners[REQUESTER].withhold[0][int'(CLASS_CPL)] = 1'b0;
  phys[REQUESTER].link_down(400);
  wait_cycles(1000);
  check_counter(AXI_INT_UR_CPL, ur_before, 3, "INT_UR_CPL");
  check_counter(AXI_INT_CPL_DROP, cpl_before, 4, "INT_CPL_DROP");
  wait_links_active('1, 40000, ok);
  if (!ok) return;

  random_traffic(200, 30);
  check_port_counters(60000);
  model_close(60000);
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int LINKUP_TARGET     = 4;
localparam int LINKUP_READ_LIMIT = 250;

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
      if (pick < 50 || (pick < 85 && read_tags.size() >= LINKUP_READ_LIMIT) ||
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

  axi_read(port_reg(LINKUP_TARGET, PORT_POSTED_DROP), posted_before);
  axi_read(port_reg(LINKUP_TARGET, PORT_CPL_DROP), cpl_before);
  axi_read(AXI_INT_UR_CPL, ur_before);
  mark_host       = model_env.egress_log[0].size();
  posted_drops[0] = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[0]   = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_POSTED,
                                              1'b1);
  cpl_drops[0]    = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[0]      = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_CPL,
                                              1'b1);

  total_order_errors = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    linkup_round(LINKUP_TARGET, order_errors);
    total_order_errors += order_errors;
    wait_links_active('1, 20000, ok);
    if (!ok) return;
  end
  model_close(60000);

  // Flushed TLPs counted at the port, flushed reads completed with UR
  posted_drops[1] = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_POSTED);
  posted_cut[1]   = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_POSTED,
                                              1'b1);
  cpl_drops[1]    = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_CPL);
  cpl_cut[1]      = model_env.sb.egress_drops(LINKUP_TARGET, gsw_model_pkg::DROP_PORT_CPL,
                                              1'b1);
  $display("NOTE  traffic across %0d link-ups, %0d writes and %0d completions dropped, %0d UR completions, %0d order errors",
           ROUNDS, posted_drops[1] - posted_drops[0], cpl_drops[1] - cpl_drops[0],
           status_since(0, mark_host, STATUS_UR), total_order_errors);
  check_counter_rise(port_reg(LINKUP_TARGET, PORT_POSTED_DROP), posted_before,
                     posted_drops[1] - posted_drops[0], posted_cut[1] - posted_cut[0],
                     "POSTED_DROP of the target port");
  check_counter_rise(port_reg(LINKUP_TARGET, PORT_CPL_DROP), cpl_before,
                     cpl_drops[1] - cpl_drops[0], cpl_cut[1] - cpl_cut[0],
                     "CPL_DROP of the target port");
  check_counter_rise(AXI_INT_UR_CPL, ur_before, status_since(0, mark_host, STATUS_UR), 0,
                     "INT_UR_CPL");
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int TX_HELD_PORT = 3;

// ============================================================================
// Transmit start held across a link-down
// ============================================================================
// The PHY of port 3 holds ready low from a TLP start it has not taken, drops
// LinkUp and keeps ready low for a while after LinkUp rises. The start must
// be withdrawn without a take, a TLP of the old link must never be offered on
// the new one, and traffic to the port flows again.
task automatic test_tx_start_held();
  int unsigned down_cycles[4] = '{12, 40, 150, 400};
  int unsigned after_up[4]    = '{0, 8, 30, 2};
  int          waited;
  bit          ok;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  foreach (down_cycles[round]) begin
    longint unsigned holds;
    longint unsigned withdrawn;
    holds                               = phys[TX_HELD_PORT].ready_holds;
    withdrawn                           = phys[TX_HELD_PORT].tx_withdrawn;
    phys[TX_HELD_PORT].hold_down_cycles = down_cycles[round];
    phys[TX_HELD_PORT].hold_after_up    = after_up[round];
    phys[TX_HELD_PORT].hold_ready_arm   = 1'b1;

    // Stream to the port until a start is held
    waited = 0;
    while (phys[TX_HELD_PORT].ready_holds == holds && waited < PORT_STREAM_LIMIT) begin
      if (partners[0].tx_q.size() < 2) begin
        partners[0].send(make_write(0, TX_HELD_PORT, 1 + $urandom_range(63)));
      end
      if (partners[1].tx_q.size() < 2) begin
        partners[1].send(make_read(1, TX_HELD_PORT, 1 + $urandom_range(15)));
      end
      @(posedge clk);
      waited++;
    end
    if (phys[TX_HELD_PORT].ready_holds == holds) begin
      phys[TX_HELD_PORT].hold_ready_arm = 1'b0;
      tb_error($sformatf("port %0d: no TLP start held in %0d cycles", TX_HELD_PORT, waited));
      return;
    end

    // The stream stops, the port returns and the watch runs out
    waited = 0;
    while (phys[TX_HELD_PORT].hold_busy && waited < PORT_STREAM_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (phys[TX_HELD_PORT].tx_withdrawn == withdrawn) begin
      tb_error($sformatf("port %0d: held start not withdrawn while LinkUp was low",
                         TX_HELD_PORT));
    end
    wait_links_active(8'(1 << TX_HELD_PORT), 20000, ok);
    if (!ok) return;
    settle(20000);
    $display("NOTE  port %0d: start held over %0d cycles down and %0d after LinkUp rose",
             TX_HELD_PORT, down_cycles[round], after_up[round]);
  end

  if (phys[TX_HELD_PORT].old_starts_offered != 0) begin
    tb_error($sformatf("port %0d: %0d held starts offered on the new link", TX_HELD_PORT,
                       phys[TX_HELD_PORT].old_starts_offered));
  end
  random_traffic(200, 20);
  model_close(60000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_reset_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_traffic":            `GSW_TEST(test_reset_traffic())
    "upstream_linkdown":        `GSW_TEST(test_upstream_linkdown())
    "upstream_linkdown_flight": `GSW_TEST(test_upstream_linkdown_flight())
    "reset_first_access":       `GSW_TEST(test_reset_first_access())
    "sbr_downstream":           `GSW_TEST(test_sbr_downstream())
    "sbr_upstream":             `GSW_TEST(test_sbr_upstream())
    "link_disable_traffic":     `GSW_TEST(test_link_disable_traffic())
    "relink_queued":            `GSW_TEST(test_relink_queued())
    "switch_tlp_drops":         `GSW_TEST(test_switch_tlp_drops())
    "linkup_traffic":           `GSW_TEST(test_linkup_traffic())
    "tx_start_held":            `GSW_TEST(test_tx_start_held())
    default:                    found = 1'b0;
  endcase
endtask

// ============================================================================
// tb_top.sv : top-level testbench harness
// ============================================================================

module tb_top;

  timeunit 1ns;
  timeprecision 1ps;

  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_tb_pkg::*;

  localparam int unsigned AXI_ADDR_W  = 16;
  localparam realtime     HALF_PERIOD = 1.111ns;

  // ==========================================================================
  // Clock, reset and run control
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  string       test_name = "smoke";
  longint      watchdog_limit = 200000;

  always #(HALF_PERIOD) clk = ~clk;

  // Counted on the falling edge so that every model sees one value per cycle
  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      for (int port = 0; port < NUM_PORTS; port++) tb_note(partners[port].status());
      $display("RESULT: FAIL %s %0d errors", test_name, error_count + 1);
      $fatal(1, "watchdog expired after %0d cycles", watchdog_limit);
    end
  end

  // ==========================================================================
  // Switch
  // ==========================================================================
  phy_beat_t [NUM_PORTS-1:0]      phy_rx;
  logic      [NUM_PORTS-1:0]      link_up;
  phy_beat_t [NUM_PORTS-1:0]      phy_tx;
  logic      [NUM_PORTS-1:0]      phy_tx_ready;
  logic      [NUM_PORTS-1:0]      retrain_req;
  logic      [NUM_PORTS-1:0]      link_disable;

  logic [NUM_DS_PORTS-1:0]        slot_presence = '1;
  logic [NUM_DS_PORTS-1:0]        slot_attn_button = '0;
  logic [NUM_DS_PORTS-1:0]        slot_power_fault = '0;
  logic [NUM_DS_PORTS-1:0]        slot_power_good = '0;
  logic [NUM_DS_PORTS-1:0]        slot_power_en;
  logic [NUM_DS_PORTS-1:0][1:0]   slot_attn_ind;
  logic [NUM_DS_PORTS-1:0][1:0]   slot_power_ind;
  bit                             slot_auto_power = 1'b1;
  int unsigned                    slot_power_delay = 8;
  bit [NUM_DS_PORTS-1:0]          slot_manual_power = '0;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [2:0]            awprot;
  logic                  wvalid;
  logic                  wready;
  logic [31:0]           wdata;
  logic [3:0]            wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [2:0]            arprot;
  logic                  rvalid;
  logic                  rready;
  logic [31:0]           rdata;
  logic [1:0]            rresp;

  gsw_top #(
    .AXI_ADDR_W(AXI_ADDR_W)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .phy_rx_i          (phy_rx),
    .link_up_i         (link_up),
    .phy_tx_o          (phy_tx),
    .phy_tx_ready_i    (phy_tx_ready),
    .retrain_req_o     (retrain_req),
    .link_disable_o    (link_disable),
    .slot_presence_i   (slot_presence),
    .slot_attn_button_i(slot_attn_button),
    .slot_power_fault_i(slot_power_fault),
    .slot_power_good_i (slot_power_good),
    .slot_power_en_o   (slot_power_en),
    .slot_attn_ind_o   (slot_attn_ind),
    .slot_power_ind_o  (slot_power_ind),
    .s_axi_awvalid_i   (awvalid),
    .s_axi_awready_o   (awready),
    .s_axi_awaddr_i    (awaddr),
    .s_axi_awprot_i    (awprot),
    .s_axi_wvalid_i    (wvalid),
    .s_axi_wready_o    (wready),
    .s_axi_wdata_i     (wdata),
    .s_axi_wstrb_i     (wstrb),
    .s_axi_bvalid_o    (bvalid),
    .s_axi_bready_i    (bready),
    .s_axi_bresp_o     (bresp),
    .s_axi_arvalid_i   (arvalid),
    .s_axi_arready_o   (arready),
    .s_axi_araddr_i    (araddr),
    .s_axi_arprot_i    (arprot),
    .s_axi_rvalid_o    (rvalid),
    .s_axi_rready_i    (rready),
    .s_axi_rdata_o     (rdata),
    .s_axi_rresp_o     (rresp)
  );

  // ==========================================================================
  // Link models
  // ==========================================================================
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_link
    phy_beat_t  partner_tx;
    phy_beat_t  partner_rx;
    logic       partner_up;
    logic       partner_take;
    logic [4:0] partner_inject;

    gsw_phy_model #(
      .PORT(port)
    ) u_phy (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phy_rx_o         (phy_rx[port]),
      .link_up_o        (link_up[port]),
      .phy_tx_i         (phy_tx[port]),
      .phy_tx_ready_o   (phy_tx_ready[port]),
      .retrain_req_i    (retrain_req[port]),
      .link_disable_i   (link_disable[port]),
      .partner_link_up_o(partner_up),
      .partner_take_o   (partner_take),
      .partner_beat_i   (partner_tx),
      .partner_beat_o   (partner_rx),
      .partner_inject_o (partner_inject)
    );

    gsw_partner_bfm #(
      .PORT(port)
    ) u_partner (
      .clk_i      (clk),
      .link_up_i  (partner_up),
      .rx_beat_i  (partner_rx),
      .rx_inject_i(partner_inject),
      .tx_take_i  (partner_take),
      .tx_beat_o  (partner_tx)
    );
  end

  // Slot power: power good follows power enable after a delay, except on
  // slots that a test drives itself
  for (genvar slot = 0; slot < NUM_DS_PORTS; slot++) begin : g_slot
    int unsigned power_timer;
    always @(posedge clk) begin
      if (slot_auto_power && !slot_manual_power[slot]) begin
        if (slot_power_en[slot] !== 1'b1) begin
          power_timer = 0;
          slot_power_good[slot] <= 1'b0;
        end else if (power_timer < slot_power_delay) begin
          power_timer++;
        end else begin
          slot_power_good[slot] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Management
  // ==========================================================================
  gsw_axi_bfm #(
    .ADDR_W(AXI_ADDR_W)
  ) u_axi (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_o(awvalid),
    .awready_i(awready),
    .awaddr_o (awaddr),
    .awprot_o (awprot),
    .wvalid_o (wvalid),
    .wready_i (wready),
    .wdata_o  (wdata),
    .wstrb_o  (wstrb),
    .bvalid_i (bvalid),
    .bready_o (bready),
    .bresp_i  (bresp),
    .arvalid_o(arvalid),
    .arready_i(arready),
    .araddr_o (araddr),
    .arprot_o (arprot),
    .rvalid_i (rvalid),
    .rready_o (rready),
    .rdata_i  (rdata),
    .rresp_i  (rresp)
  );

  // ==========================================================================
  // Test tasks
  // ==========================================================================
  // The shared tasks are kept out of line in the Verilator build, because
  // inlined at each of their thousands of calls they made most of its code.
  // Such a task must not drive a switch input, because Verilator does not
  // order the logic that an out-of-line task feeds.
  /* verilator lint_off IMPURE */

  task automatic wait_cycles(input int unsigned cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  // Reset asserted off the clock edge and released on a falling edge
  task automatic reset_dut(input int unsigned cycles = 16);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every port in the mask active with VC0 initialized, and VC1 where enabled
  task automatic wait_links_active(input bit [NUM_PORTS-1:0] mask, input int unsigned timeout,
                                   output bit ok);
    /*verilator no_inline_task*/
    bit all_up;
    ok = 1'b0;
    repeat (timeout) begin
      @(posedge clk);
      all_up = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mask[port] && !(partners[port].active() &&
                            (!partners[port].vc1_enable || partners[port].vc_ready(1)))) begin
          all_up = 1'b0;
        end
      end
      if (all_up) begin
        ok = 1'b1;
        return;
      end
    end
    tb_error($sformatf("links %b not active after %0d cycles", mask, timeout));
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (mask[port]) tb_note(partners[port].status());
    end
  endtask

  // Next TLP received by the partner of a port, or null after the timeout
  task automatic wait_rx(input int port, input int unsigned timeout, output gsw_tlp tlp);
    /*verilator no_inline_task*/
    tlp = null;
    repeat (timeout) begin
      if (partners[port].pop_rx(tlp)) return;
      @(posedge clk);
    end
    void'(partners[port].pop_rx(tlp));
  endtask

  // First received completion with a requester ID and tag, taken out of order
  task automatic wait_cpl(input int port, input bit [15:0] rid, input bit [7:0] tag,
                          input int unsigned timeout, output gsw_tlp tlp);
    /*verilator no_inline_task*/
    tlp = null;
    repeat (timeout) begin
      foreach (partners[port].rx_q[index]) begin
        gsw_tlp item = partners[port].rx_q[index];
        if (item.is_cpl() && item.requester_id() == rid && item.tag() == tag) begin
          tlp = item;
          partners[port].rx_q.delete(index);
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  // All partners in the mask have sent everything and been acknowledged
  task automatic wait_partners_idle(input bit [NUM_PORTS-1:0] mask, input int unsigned timeout,
                                    output bit ok);
    /*verilator no_inline_task*/
    ok = 1'b0;
    repeat (timeout) begin
      bit idle = 1'b1;
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mask[port] && !partners[port].idle()) idle = 1'b0;
      end
      if (idle) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  task automatic axi_write(input logic [AXI_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bit         ok;
    u_axi.write(addr, data, strb, resp, ok);
    if (ok && resp != 2'b00) tb_error($sformatf("AXI write to %h gave response %0d", addr, resp));
  endtask

  task automatic axi_read(input logic [AXI_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bit         ok;
    u_axi.read(addr, data, resp, ok);
    if (ok && resp != 2'b00) tb_error($sformatf("AXI read of %h gave response %0d", addr, resp));
  endtask

  // --------------------------------------------------------------------------
  // Configuration requests from the host
  // --------------------------------------------------------------------------
  bit [7:0] host_tag;

  // Port 0 sends the request and waits for its completion. Data is the
  // register value, swapped to and from wire order here. The completer ID of
  // bridge 0 follows its primary bus number, so the write that sets it skips
  // the ID check.
  task automatic host_cfg(input bit write, input int port, input int offset,
                          input bit [31:0] wdata, output bit [31:0] rdata,
                          output bit [2:0] status, input bit check_id = 1'b1);
    /*verilator no_inline_task*/
    gsw_tlp   request;
    gsw_tlp   reply;
    bit [7:0] tag = host_tag++;

    if (port == 0) begin
      request = tlp_cfg(write, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, offset, HOST_RID, tag,
                        cfg_wire(wdata));
    end else begin
      request = tlp_cfg(write, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, offset, HOST_RID, tag,
                        cfg_wire(wdata));
    end
    partners[0].send(request);
    wait_cpl(0, HOST_RID, tag, 4000, reply);
    rdata  = '0;
    status = STATUS_CA;
    if (reply == null) begin
      tb_error($sformatf("no completion for %s", request.sprint()));
      return;
    end
    status = reply.cpl_status();
    if (check_id && reply.completer_id() != bridge_id(port)) begin
      tb_error($sformatf("completer ID %04h for %s, expected %04h", reply.completer_id(),
                         request.sprint(), bridge_id(port)));
    end
    if (reply.byte_count() != 12'd4 || reply.lower_addr() != 7'd0) begin
      tb_error($sformatf("byte count %0d, lower address %0h for %s", reply.byte_count(),
                         reply.lower_addr(), request.sprint()));
    end
    if (status == STATUS_SC && reply.has_data() == write) begin
      tb_error($sformatf("%s for %s", reply.kind_name(), request.sprint()));
    end
    if (reply.has_data()) rdata = cfg_wire(reply.payload[0]);
  endtask

  task automatic host_cfg_write(input int port, input int offset, input bit [31:0] data,
                                input bit check_id = 1'b1);
    /*verilator no_inline_task*/
    bit [31:0] unused;
    bit [2:0]  status;
    host_cfg(1'b1, port, offset, data, unused, status, check_id);
    if (status != STATUS_SC) begin
      tb_error($sformatf("config write port %0d offset %03h status %0d", port, offset, status));
    end
  endtask

  task automatic host_cfg_read(input int port, input int offset, output bit [31:0] data);
    /*verilator no_inline_task*/
    bit [2:0] status;
    host_cfg(1'b0, port, offset, '0, data, status);
    if (status != STATUS_SC) begin
      tb_error($sformatf("config read port %0d offset %03h status %0d", port, offset, status));
    end
  endtask

  // Bus numbers, memory windows and enables on every bridge, by configuration
  // requests from the host; stops at the first failure
  task automatic enumerate_minimal();
    /*verilator no_inline_task*/
    int unsigned errors_before = error_count;
    host_cfg_write(0, CFG_BUS, {8'h00, port_bus(NUM_PORTS - 1), INTERNAL_BUS, UPSTREAM_BUS},
                   1'b0);
    host_cfg_write(0, CFG_MEM_RANGE, mem_range(WINDOW_BASE, WINDOW_SIZE * NUM_DS_PORTS));
    host_cfg_write(0, CFG_COMMAND, 32'h0000_0006);
    if (error_count != errors_before) return;
    for (int port = 1; port < NUM_PORTS; port++) begin
      host_cfg_write(port, CFG_BUS, {8'h00, port_bus(port), port_bus(port), INTERNAL_BUS});
      host_cfg_write(port, CFG_MEM_RANGE, mem_range(port_window(port), WINDOW_SIZE));
      host_cfg_write(port, CFG_COMMAND, 32'h0000_0006);
      if (error_count != errors_before) return;
    end
  endtask

  // The same settings through the management window
  task automatic enumerate_axi();
    axi_write(16'h8000 + 16'(CFG_BUS), {8'h00, port_bus(NUM_PORTS - 1), INTERNAL_BUS,
                                        UPSTREAM_BUS});
    axi_write(16'h8000 + 16'(CFG_MEM_RANGE), mem_range(WINDOW_BASE,
                                                       WINDOW_SIZE * NUM_DS_PORTS));
    axi_write(16'h8000 + 16'(CFG_COMMAND), 32'h0000_0006);
    for (int port = 1; port < NUM_PORTS; port++) begin
      logic [15:0] base = 16'h8000 + 16'(port) * 16'h1000;
      axi_write(base + 16'(CFG_BUS), {8'h00, port_bus(port), port_bus(port), INTERNAL_BUS});
      axi_write(base + 16'(CFG_MEM_RANGE), mem_range(port_window(port), WINDOW_SIZE));
      axi_write(base + 16'(CFG_COMMAND), 32'h0000_0006);
    end
  endtask

  // --------------------------------------------------------------------------
  // Random start
  // --------------------------------------------------------------------------
  // The simulator's random initial state is paired with a run of cycles out
  // of reset, so the first reset meets whatever that state produced.
  task automatic random_start();
    for (int port = 0; port < NUM_PORTS; port++) begin
      phys[port].rate_phase = $urandom_range(phys[port].rate_den - 1);
      phys[port].up_delay   = 16 + $urandom_range(32);
    end
    // The switch powers up in its random state and reset falls before the
    // first clock edge, so nothing is checked before the reset has acted
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic finish_test();
    if (error_count == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) tb_note(partners[port].status());
      $display("RESULT: FAIL %s %0d errors", test_name, error_count);
      $fatal(1, "%0d errors", error_count);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "gsw_smoke.svh"
  `include "gsw_tests_common.svh"
  `include "gsw_tests_credit.svh"
  `include "gsw_tests_dll.svh"
  `include "gsw_tests_buffer.svh"
  `include "gsw_tests_order.svh"
  `include "gsw_tests_egress.svh"
  `include "gsw_tests_err.svh"
  `include "gsw_tests_irq.svh"
  `include "gsw_tests_config.svh"
  `include "gsw_tests_reset.svh"
  `include "gsw_tests_traffic.svh"

  initial begin
    bit found;

    build_env();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));

`ifdef GSW_RANDOM_INIT
    random_start();
`else
    rst_n = 1'b0;
`endif
    reset_dut();

    if (test_name == "smoke") begin
      test_smoke();
    end else begin
      gsw_run_credit_test(test_name, found);
      if (!found) gsw_run_dll_test(test_name, found);
      if (!found) gsw_run_buffer_test(test_name, found);
      if (!found) gsw_run_order_test(test_name, found);
      if (!found) gsw_run_egress_test(test_name, found);
      if (!found) gsw_run_err_test(test_name, found);
      if (!found) gsw_run_irq_test(test_name, found);
      if (!found) gsw_run_config_test(test_name, found);
      if (!found) gsw_run_reset_test(test_name, found);
      if (!found) gsw_run_traffic_test(test_name, found);
      if (!found) tb_error($sformatf("no test named %s", test_name));
    end
    finish_test();
  end

endmodule

// ============================================================================
// gsw_tests_common.svh : tasks and checks shared by the top-level tests
// ============================================================================

/* verilator lint_off IMPURE */

`include "gsw_test_call.svh"

// ============================================================================
// Plan of addresses and IDs
// ============================================================================
// Host memory sits below the switch windows, and above 4 GiB outside every
// prefetchable window. Port p has a prefetchable window at (0x10 + p) << 32.
localparam bit [63:0] HOST_MEMORY      = 64'h0000_0000_1000_0000;
localparam bit [63:0] HOST_MEMORY_HIGH = 64'h0000_0020_0000_0000;
localparam bit [63:0] UNCLAIMED_MEMORY = 64'h0000_0000_9000_0000;
localparam bit [31:0] PREF_UPPER_BASE  = 32'h0000_0010;
localparam bit [7:0]  EXTRA_BUS        = 8'd10;
localparam int        CFG_PREF_BASE_U  = 'h28;
localparam int        CFG_PREF_LIMIT_U = 'h2C;
localparam int        CFG_BRIDGE_CTRL  = 'h3C;
localparam int        CFG_VC0_CTRL     = 'h114;
localparam int        CFG_VC1_CTRL     = 'h120;
localparam bit [7:0]  VC1_TCS          = 8'h80;

localparam logic [15:0] AXI_ID           = 16'h0000;
localparam logic [15:0] AXI_SCRATCH      = 16'h0008;
localparam logic [15:0] AXI_INT_UR_CPL   = 16'h0024;
localparam logic [15:0] AXI_INT_P_DROP   = 16'h0028;
localparam logic [15:0] AXI_PORT_BASE    = 16'h1000;
localparam logic [15:0] AXI_CFG_BASE     = 16'h8000;

gsw_model_pkg::gsw_env model_env;
bit                    idle_reached;
int                    model_errors_counted;
bit [7:0]              source_tag[NUM_PORTS];
bit [31:0]             payload_seed = 32'h1000_0000;

// ============================================================================
// Helpers
// ============================================================================
function automatic bit [15:0] source_rid(input int port);
  return (port == 0) ? HOST_RID : {port_bus(port), 8'h00};
endfunction

// A DW-aligned address in the space of a port, with room for len_dw in one 4 KiB page
function automatic bit [63:0] target_address(input int port, input int len_dw,
                                             input bit wide = 1'b0);
  bit [63:0] page;
  int        first_dw;
  page     = 64'($urandom_range(255)) << 12;
  first_dw = $urandom_range(1024 - len_dw);
  if (port == 0) begin
    return (wide ? HOST_MEMORY_HIGH : HOST_MEMORY) + page + 64'(first_dw * 4);
  end
  if (wide) begin
    return {PREF_UPPER_BASE + 32'(port), 32'h0} + page + 64'(first_dw * 4);
  end
  return 64'(port_window(port)) + page + 64'(first_dw * 4);
endfunction

function automatic bit [7:0] next_tag(input int port);
  return source_tag[port]++;
endfunction

function automatic gsw_tlp make_write(input int source, input int target, input int len_dw,
                                      input int tc = 0, input bit wide = 1'b0);
  gsw_tlp tlp;
  tlp = tlp_mem_write(target_address(target, len_dw, wide), pattern(len_dw, payload_seed),
                      source_rid(source), next_tag(source), tc);
  payload_seed += 32'h0001_0003;
  return tlp;
endfunction

function automatic gsw_tlp make_read(input int source, input int target, input int len_dw,
                                     input int tc = 0, input bit wide = 1'b0);
  return tlp_mem_read(target_address(target, len_dw, wide), len_dw, source_rid(source),
                      next_tag(source), tc);
endfunction

function automatic int random_length();
  int pick;
  pick = $urandom_range(99);
  if (pick < 20) return 1;
  if (pick < 50) return 1 + $urandom_range(15);
  if (pick < 85) return 16 + $urandom_range(48);
  return 64 + $urandom_range(64);
endfunction

function automatic int other_port(input int port);
  int pick;
  pick = $urandom_range(NUM_PORTS - 2);
  return (pick >= port) ? pick + 1 : pick;
endfunction

function automatic bit partners_quiet();
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (!partners[port].idle()) return 1'b0;
  end
  return 1'b1;
endfunction

// Model, scoreboard and link checkers start with the test
task automatic model_start();
  model_env = gsw_model_pkg::get_env();
  model_env.reset();
  model_errors_counted = 0;
  model_env.verbose    = $test$plusargs("MODEL_VERBOSE");
  model_env.sb.verbose = model_env.verbose;
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].completer_id = source_rid(port);
    source_tag[port]            = 8'h00;
  end
endtask

// Model and scoreboard errors count in the run as they happen, so a watchdog stop reports them
always @(posedge clk) begin
  if (model_env != null && model_env.total_errors() > model_errors_counted) begin
    error_count          += model_env.total_errors() - model_errors_counted;
    model_errors_counted  = model_env.total_errors();
  end
end

// Wait until every owed TLP has arrived, then check that nothing else is owed
task automatic model_close(input int unsigned timeout = 30000);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (waited < timeout && !(model_env.sb.total_outstanding() == 0 && partners_quiet())) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(300);
  model_env.sb.final_check();
  wait_cycles(2);
  for (int port = 0; port < NUM_PORTS; port++) begin
    $display("NOTE  port %0d: %0d TLPs delivered as predicted", port,
             model_env.sb.delivered[port]);
  end
endtask

// Partners have sent and had acknowledged everything, and nothing is owed
task automatic settle(input int unsigned timeout);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  wait_cycles(20);
  while (waited < timeout && !(partners_quiet() && model_env.sb.total_outstanding() == 0)) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic wait_delivered(input int port, input int count, input int unsigned timeout);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (waited < timeout && model_env.sb.delivered[port] < count) begin
    @(posedge clk);
    waited++;
  end
endtask

// Raw configuration request from the host; the scoreboard checks its completion
task automatic host_cfg_raw(input bit write, input bit type1, input bit [7:0] bus,
                            input bit [4:0] device, input bit [2:0] function_num,
                            input int offset, input bit [31:0] value,
                            input bit [3:0] byte_enable = 4'hF);
  /*verilator no_inline_task*/
  gsw_tlp request;
  gsw_tlp reply;
  bit [7:0] tag;
  tag     = host_tag++;
  request = tlp_cfg(write, type1, bus, device, function_num, offset, HOST_RID, tag,
                    cfg_wire(value), byte_enable);
  partners[0].send(request);
  wait_cpl(0, HOST_RID, tag, 4000, reply);
  if (reply == null) begin
    tb_error($sformatf("no completion for %s", request.sprint()));
  end
endtask

// Three leading DWs as given, then a payload whose first DW may be given
task automatic send_raw(input int port, input bit [31:0] word0, input bit [31:0] word1,
                        input bit [31:0] word2, input int payload_dws,
                        input bit [31:0] first_payload = 32'h0000_0001);
  dw_q_t header;
  dw_q_t data;
  header.push_back(word0);
  header.push_back(word1);
  header.push_back(word2);
  for (int index = 0; index < payload_dws; index++) begin
    data.push_back((index == 0) ? first_payload : 32'h0000_0000);
  end
  partners[port].send(tlp_raw(header, data));
endtask

// Minimal plan, then a wider bus range on port 7, prefetchable windows and VC1
task automatic enumerate_full(input bit [NUM_PORTS-1:0] vc1_ports = '0);
  /*verilator no_inline_task*/
  bit ok;
  enumerate_minimal();
  host_cfg_write(0, CFG_BUS, {8'h00, EXTRA_BUS, INTERNAL_BUS, UPSTREAM_BUS}, 1'b0);
  host_cfg_write(NUM_PORTS - 1, CFG_BUS,
                 {8'h00, EXTRA_BUS, port_bus(NUM_PORTS - 1), INTERNAL_BUS});
  host_cfg_write(0, CFG_PREF, {12'hFFF, 4'h0, 12'h000, 4'h0});
  host_cfg_write(0, CFG_PREF_BASE_U, PREF_UPPER_BASE + 1);
  host_cfg_write(0, CFG_PREF_LIMIT_U, PREF_UPPER_BASE + NUM_PORTS - 1);
  for (int port = 1; port < NUM_PORTS; port++) begin
    host_cfg_write(port, CFG_PREF, {12'h0FF, 4'h0, 12'h000, 4'h0});
    host_cfg_write(port, CFG_PREF_BASE_U, PREF_UPPER_BASE + 32'(port));
    host_cfg_write(port, CFG_PREF_LIMIT_U, PREF_UPPER_BASE + 32'(port));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (vc1_ports[port]) begin
      host_cfg_write(port, CFG_VC0_CTRL, {24'h0, ~VC1_TCS});
      host_cfg_write(port, CFG_VC1_CTRL, {1'b1, 23'h0, VC1_TCS});
      partners[port].vc1_tc_mask = VC1_TCS;
      partners[port].vc1_enable  = 1'b1;
    end
  end
  wait_links_active('1, 20000, ok);
endtask

// Links up, plan programmed, model running
task automatic bring_up(input bit [NUM_PORTS-1:0] vc1_ports = '0);
  /*verilator no_inline_task*/
  bit ok;
  model_start();
  wait_links_active(1, 20000, ok);
  enumerate_full(vc1_ports);
endtask

// Mixed requests from every port, each port keeping a few TLPs queued
task automatic random_traffic(input int count, input int read_percent,
                              input bit [NUM_PORTS-1:0] sources = '1, input int depth = 6);
  /*verilator no_inline_task*/
  int sent;
  int idle_cycles;
  sent        = 0;
  idle_cycles = 0;
  while (sent < count) begin
    if (idle_cycles > 20000) begin
      tb_error($sformatf("traffic stalled with %0d of %0d TLPs queued", sent, count));
      return;
    end
    idle_cycles++;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sources[port] && partners[port].tx_q.size() < depth && sent < count) begin
        int target;
        int length;
        bit wide;
        idle_cycles = 0;
        target      = other_port(port);
        length = random_length();
        wide   = $urandom_range(3) == 0;
        if ($urandom_range(99) < read_percent) begin
          partners[port].send(make_read(port, target, length, 0, wide));
        end else begin
          partners[port].send(make_write(port, target, length, 0, wide));
        end
        sent++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic auto_complete_all(input bit enable);
  for (int port = 0; port < NUM_PORTS; port++) begin
    partners[port].auto_complete = enable;
  end
endtask

task automatic keep_received(input bit enable);
  for (int port = 1; port < NUM_PORTS; port++) begin
    partners[port].keep_rx = enable;
    partners[port].rx_q.delete();
  end
endtask

function automatic int count_class(input int port, input tlp_class_e cls, input int source = -1);
  int count;
  count = 0;
  for (int index = 0; index < model_env.egress_log[port].size(); index++) begin
    if (model_env.egress_log[port][index].klass() == cls &&
        (source < 0 || model_env.egress_log[port][index].requester_id() == source_rid(source) ||
         (cls == CLASS_CPL && model_env.egress_log[port][index].completer_id() ==
          source_rid(source)))) begin
      count++;
    end
  end
  return count;
endfunction

// ============================================================================
// Management interface
// ============================================================================
function automatic logic [15:0] cfg_window(input int bridge, input int offset);
  return AXI_CFG_BASE + 16'(bridge * 'h1000) + 16'(offset);
endfunction

task automatic check_cfg_window(input int bridge, input int offset);
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] known;
  axi_read(cfg_window(bridge, offset), data);
  model_env.model.bridges[bridge].read(offset / 4, value, known);
  if (((data ^ value) & known) != 0) begin
    tb_error($sformatf("bridge %0d offset %03h through AXI %08h, model %08h (mask %08h)", bridge,
                       offset, data, value, known));
  end
endtask

// ============================================================================
// Permutation load
// ============================================================================
// Each port sends 256-byte writes to port (p + 1) mod 8, with queues kept full
task automatic permutation_load(input int unsigned cycles, input int shift = 1);
  /*verilator no_inline_task*/
  for (int unsigned step = 0; step < cycles; step++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partners[port].tx_q.size() < 4) begin
        partners[port].send(make_write(port, (port + shift) % NUM_PORTS, 64));
      end
    end
    @(posedge clk);
  end
endtask

function automatic real worst_utilisation(output int worst_port);
  real worst;
  real ratio;
  worst      = 2.0;
  worst_port = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    ratio = (model_env.offered_beats[port] == 0) ? 0.0 :
            real'(model_env.tlp_beats[port]) / real'(model_env.offered_beats[port]);
    if (ratio < worst) begin
      worst      = ratio;
      worst_port = port;
    end
  end
  return worst;
endfunction

// ============================================================================
// Registers and codes
// ============================================================================
localparam int        CFG_SLOT_CTL    = 'h58;
localparam int        CFG_DPC_STATUS  = 'h1A8;

localparam bit [31:0] CMD_DEFAULT     = 32'h0000_0006;
localparam bit [31:0] CMD_NO_MASTER   = 32'h0000_0002;

localparam bit [7:0]  CODE_ASSERT_INTA   = 8'h20;
localparam bit [7:0]  CODE_DEASSERT_INTA = 8'h24;
localparam bit [7:0]  CODE_PME_TURN_OFF  = 8'h19;
localparam bit [7:0]  CODE_PME_TO_ACK    = 8'h1B;
localparam bit [7:0]  CODE_VENDOR_1      = 8'h7F;

localparam logic [15:0] AXI_INT_MSG_BCAST  = 16'h0030;
localparam logic [15:0] AXI_INT_MSG_DROP   = 16'h0044;
localparam logic [15:0] AXI_INT_BCAST_DROP = 16'h0048;

// Cycles for a slot input or a message to take effect and its result to leave on port 0
localparam int unsigned EVENT_GAP = 400;

// ============================================================================
// PME_Turn_Off responder
// ============================================================================
// Each partner answers every PME_Turn_Off it receives with PME_TO_Ack after
// its own delay, unless told not to answer.
class gsw_pme_responder extends gsw_tlp_observer;
  int     turn_offs[NUM_PORTS];
  int     answers;
  bit     answer[NUM_PORTS];
  int     delay[NUM_PORTS];
  longint due[NUM_PORTS][$];

  function new();
    for (int port = 0; port < NUM_PORTS; port++) begin
      answer[port] = 1'b1;
      delay[port]  = 40;
    end
  endfunction

  virtual function void tlp_received(int port, gsw_tlp tlp);
    if (port == 0 || !tlp.is_msg() || tlp.msg_code() != CODE_PME_TURN_OFF) return;
    turn_offs[port]++;
    if (answer[port]) due[port].push_back(longint'(cycle) + longint'(delay[port]));
  endfunction

  virtual function void link_changed(int port, bit up);
    if (!up) due[port].delete();
  endfunction
endclass

gsw_pme_responder pme_responder;

always @(posedge clk) begin
  if (pme_responder != null) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (pme_responder.due[port].size() != 0 &&
          pme_responder.due[port][0] <= longint'(cycle)) begin
        void'(pme_responder.due[port].pop_front());
        if (partners[port].active()) begin
          partners[port].send(tlp_message(CODE_PME_TO_ACK, ROUTE_GATHER, source_rid(port)));
          pme_responder.answers++;
        end
      end
    end
  end
end

task automatic pme_responder_start();
  if (pme_responder == null) begin
    pme_responder = new();
    add_observer(pme_responder);
  end
endtask

// ============================================================================
// Slot inputs seen by the model
// ============================================================================
always @(negedge clk) begin
  if (model_env != null && rst_n === 1'b1) begin
    for (int slot = 0; slot < NUM_DS_PORTS; slot++) begin
      model_env.irq.sample(slot + 1, slot_presence[slot], slot_attn_button[slot],
                           slot_power_fault[slot], slot_power_good[slot]);
    end
    model_env.irq.poll();
  end
end

// ============================================================================
// Register access
// ============================================================================
// Slot Control alone (bytes 0 and 1), which is a command
task automatic slot_command(input int port, input bit [15:0] control);
  /*verilator no_inline_task*/
  host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(port - 1), 3'd0, CFG_SLOT_CTL, {16'h0, control},
               4'b0011);
endtask

// Slot outputs and link holds against the model
task automatic check_slot_pins(input string step);
  for (int port = 1; port < NUM_PORTS; port++) begin
    if (slot_power_en[port - 1] !== model_env.irq.power_enable(port)) begin
      tb_error($sformatf("%s: slot_power_en_o of port %0d is %b, expected %b", step, port,
                         slot_power_en[port - 1], model_env.irq.power_enable(port)));
    end
    if (slot_attn_ind[port - 1] !== model_env.irq.attention_indicator(port) ||
        slot_power_ind[port - 1] !== model_env.irq.power_indicator(port)) begin
      tb_error($sformatf("%s: indicators of port %0d are %b/%b, expected %b/%b", step, port,
                         slot_attn_ind[port - 1], slot_power_ind[port - 1],
                         model_env.irq.attention_indicator(port),
                         model_env.irq.power_indicator(port)));
    end
    if (model_env.irq.link_held(port) && link_disable[port] !== 1'b1) begin
      tb_error($sformatf("%s: link of port %0d not held while its slot is not On", step,
                         port));
    end
    if (!model_env.irq.link_held(port) && !link_held_elsewhere(port) &&
        link_disable[port] !== 1'b0) begin
      tb_error($sformatf("%s: link of port %0d held, with its slot %s", step, port,
                         slot_presence[port - 1] ? "On" : "empty"));
    end
  end
endtask

// Causes of a link hold other than the slot
function automatic bit link_held_elsewhere(input int port);
  return !model_env.model.port_active[0] || model_env.model.contained[port] ||
         model_env.model.bridges[0].secondary_reset() ||
         model_env.model.bridges[port].secondary_reset();
endfunction

task automatic irq_bring_up();
  bring_up();
  model_env.irq.verbose = $test$plusargs("IRQ_VERBOSE");
  auto_complete_all(1'b1);
  keep_received(1'b0);
endtask

// Wait until the owed upstream TLPs have left
// Completions of the host's own reads are dropped from its queue, so that a
// later configuration request cannot take one with the same tag.
task automatic irq_settle(input int unsigned cycles = EVENT_GAP);
  /*verilator no_inline_task*/
  wait_cycles(cycles);
  settle(20000);
  partners[0].rx_q.delete();
endtask

function automatic int upstream_count(input bit [7:0] code);
  int count;
  count = 0;
  foreach (model_env.egress_log[0][index]) begin
    if (model_env.egress_log[0][index].is_msg() &&
        model_env.egress_log[0][index].msg_code() == code) begin
      count++;
    end
  end
  return count;
endfunction

task automatic send_intx(input int port, input int pin, input bit level, input int tc = 0);
  /*verilator no_inline_task*/
  partners[port].send(tlp_message((level ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA) + 8'(pin),
                                  ROUTE_LOCAL, source_rid(port), 8'h00, 32'h0, 32'h0, , tc));
endtask

task automatic check_counter(input logic [15:0] addr, input bit [31:0] start_value,
                             input int expected, input string name);
  bit [31:0] end_value;
  axi_read(addr, end_value);
  if (end_value - start_value != 32'(expected)) begin
    tb_error($sformatf("%s rose by %0d, expected %0d", name, end_value - start_value, expected));
  end
endtask

// ============================================================================
// PME_Turn_Off and PME_TO_Ack
// ============================================================================
task automatic turn_off();
  /*verilator no_inline_task*/
  partners[0].send(tlp_message(CODE_PME_TURN_OFF, ROUTE_BCAST, HOST_RID));
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int          CFG_DEV_CTL      = 'h48;
localparam int          CFG_AER_UNC_STS  = 'h144;
localparam int          CFG_AER_COR_STS  = 'h150;
localparam int          CFG_AER_POINTER  = 'h158;
localparam int          CFG_AER_HEADER   = 'h15C;
localparam int          CFG_ACS_CTL      = 'h184;
localparam int          CFG_DPC_CTL      = 'h1A4;
localparam int          CFG_DPC_STS      = 'h1A8;
localparam logic [15:0] AXI_INT_CA_CPL   = 16'h0040;
localparam logic [15:0] PORT_POSTED_DROP = 16'h0078;
localparam logic [15:0] PORT_CPL_DROP    = 16'h007C;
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
  model_env.mgmt_write(bridge, offset / 4, strobe, data, model_env.axi_write_taken);
  model_env.take_model_events();
endtask

// ============================================================================
// Wait of a released or returning port
// ============================================================================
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

task automatic clear_err_status(input int bridge);
  err_cfg_write(bridge, CFG_AER_UNC_STS, 32'hFFFF_FFFF, 4'hF);
  err_cfg_write(bridge, CFG_AER_COR_STS, 32'hFFFF_FFFF, 4'hF);
endtask

// Device Control enables (COR, NONFATAL, FATAL, UR) and Command SERR# Enable
task automatic set_reporting(input int bridge, input bit [3:0] enables, input bit serr);
  err_cfg_write(bridge, CFG_DEV_CTL, {24'h0, 4'h1, enables}, 4'b0001);
  err_cfg_write(bridge, CFG_COMMAND, {23'h0, serr, 8'h00}, 4'b0010);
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
  /*verilator no_inline_task*/
  tlp.port = port;
  partners[port].tx_q.push_front(tlp);
endtask

function automatic gsw_tlp bad_length_write(input int source, input int target);
  gsw_tlp tlp;
  tlp = make_write(source, target, 8);
  tlp.hdr[0][9:0] = 10'd9;
  return tlp;
endfunction

task automatic settle_errors(input int unsigned timeout = 40000);
  /*verilator no_inline_task*/
  settle(timeout);
  wait_cycles(300);
endtask

// With every buffer drained, each partner again sees the switch's full VC0 advertisement
task automatic check_credits_restored();
  /*verilator no_inline_task*/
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

// Completions with a status delivered at one port from a point of its log on
function automatic int status_since(input int port, input int first, input bit [2:0] status);
  int count;
  count = 0;
  for (int index = first; index < model_env.egress_log[port].size(); index++) begin
    if (model_env.egress_log[port][index].is_cpl() &&
        model_env.egress_log[port][index].cpl_status() == status) begin
      count++;
    end
  end
  return count;
endfunction

function automatic logic [15:0] port_reg(input int port, input logic [15:0] offset);
  return AXI_PORT_BASE + 16'(port * 'h100) + offset;
endfunction

// ============================================================================
// Queued TLPs at a link that falls and returns at once
// ============================================================================
// A counter moved by the events the model counted, plus at most the TLPs whose
// outcome is open because they were on the link when it fell
task automatic check_counter_rise(input logic [15:0] address, input logic [31:0] start_value,
                                  input int events, input int open, input string name);
  logic [31:0] value;
  int          moved;
  axi_read(address, value);
  moved = int'(value - start_value);
  $display("NOTE  %s rose by %0d, expected %0d to %0d", name, moved, events, events + open);
  if (moved < events || moved > events + open) begin
    tb_error($sformatf("%s rose by %0d, expected %0d to %0d", name, moved, events,
                       events + open));
  end
endtask

// ============================================================================
// Settings
// ============================================================================
localparam logic [15:0] PORT_NAK_RX = 16'h0050;
localparam logic [15:0] PORT_REPLAY = 16'h0058;

// ============================================================================
// Helpers
// ============================================================================
// Port 0's partner advertises two posted header credits and returns none, so
// two writes from below leave every later posted TLP on port 0 waiting
task automatic upstream_posted_limit();
  partners[0].set_credits(0, CLASS_P, 2, 16);
  partners[0].withhold[0][int'(CLASS_P)] = 1'b1;
endtask

task automatic upstream_posted_exhaust();
  for (int count = 0; count < 2; count++) begin
    partners[1].send(make_write(1, 0, 1));
  end
  wait_delivered(0, model_env.sb.delivered[0] + 2, 4000);
  wait_cycles(200);
endtask

task automatic upstream_posted_release();
  partners[0].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[0].release_held(0, CLASS_P);
endtask

// Messages with a code in a range that left port 0 from a point of its log on, in order
function automatic void upstream_messages(input int first, input bit [7:0] code_low,
                                          input bit [7:0] code_high,
                                          output gsw_model_pkg::gsw_ref_tlp found[$]);
  found.delete();
  for (int index = first; index < model_env.egress_log[0].size(); index++) begin
    gsw_model_pkg::gsw_ref_tlp seen;
    seen = model_env.egress_log[0][index];
    if (seen.is_msg() && seen.msg_code() >= code_low && seen.msg_code() <= code_high) begin
      found.push_back(seen);
    end
  end
endfunction

// ============================================================================
// Registers and settings
// ============================================================================
localparam logic [15:0] AXI_REPLAY_LIMIT   = 16'h0014;
localparam logic [15:0] AXI_COUNTER_FIRST  = 16'h0020;
localparam logic [15:0] AXI_COUNTER_LAST   = 16'h0050;
localparam logic [15:0] PORT_ARB           = 16'h0008;
localparam logic [15:0] PORT_COUNTER_FIRST = 16'h0040;
localparam logic [15:0] PORT_COUNTER_LAST  = 16'h0058;

localparam bit [31:0] BRIDGE_CTRL_SBR  = 32'h0040_0000;

// ============================================================================
// Helpers
// ============================================================================
task automatic expect_register(input logic [15:0] addr, input logic [31:0] expected,
                               input string name);
  logic [31:0] value;
  axi_read(addr, value);
  if (value !== expected) begin
    tb_error($sformatf("%s (%04h) reads %08h, expected %08h", name, addr, value, expected));
  end
endtask

// Writes from every listed source, and reads where neither end is the quiet
// port. Port 0 sends writes only, so that the host's configuration requests
// keep tags of their own.
task automatic reset_load(input int count, input bit [NUM_PORTS-1:0] sources,
                          input int quiet = -1);
  /*verilator no_inline_task*/
  int sent;
  int waited;
  sent   = 0;
  waited = 0;
  while (sent < count && waited < 20000) begin
    waited++;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sources[port] && partners[port].tx_q.size() < 6 && sent < count) begin
        int target;
        target = other_port(port);
        if (port != 0 && target != quiet && $urandom_range(99) < 30) begin
          partners[port].send(make_read(port, target, random_length()));
        end else begin
          partners[port].send(make_write(port, target, random_length()));
        end
        sent++;
        waited = 0;
      end
    end
    @(posedge clk);
  end
  if (sent < count) tb_error($sformatf("load stalled after %0d of %0d TLPs", sent, count));
endtask

// Secondary Bus Reset of a bridge, by a configuration write of Bridge Control byte 2
task automatic secondary_reset(input int bridge, input bit enable);
  /*verilator no_inline_task*/
  logic [31:0] value;
  value = enable ? BRIDGE_CTRL_SBR : 32'h0;
  if (bridge == 0) begin
    host_cfg_raw(1'b1, 1'b0, UPSTREAM_BUS, 5'd0, 3'd0, CFG_BRIDGE_CTRL, value, 4'b0100);
  end else begin
    host_cfg_raw(1'b1, 1'b1, INTERNAL_BUS, 5'(bridge - 1), 3'd0, CFG_BRIDGE_CTRL, value,
                 4'b0100);
  end
endtask

// ============================================================================
// Counters and COUNTER_CLEAR
// ============================================================================
localparam logic [15:0] AXI_COUNTER_CLEAR  = 16'h001C;
localparam logic [15:0] PORT_TLP_RX        = 16'h0040;
localparam logic [15:0] PORT_TLP_TX        = 16'h0044;
localparam logic [15:0] PORT_STALL_FIRST   = 16'h0060;

function automatic logic [15:0] port_register(input int port, input logic [15:0] offset);
  return AXI_PORT_BASE + 16'(port * 'h100) + offset;
endfunction

// TLP and byte counters of every port against the link monitor, once the links are
// quiet. The prediction may move while the counters are read, so each value must lie
// between the prediction before the first read and the one after the last.
task automatic check_port_counters(input int unsigned timeout = 30000);
  gsw_model_pkg::port_counts_t predicted;
  gsw_model_pkg::port_counts_t value;

  settle(timeout);
  wait_cycles(300);
  predicted = model_env.count_low;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int counter = 0; counter < gsw_model_pkg::NUM_PORT_COUNTS; counter++) begin
      axi_read(port_register(port, gsw_model_pkg::PORT_COUNT_OFFSET + 16'(4 * counter)),
               value[port][counter]);
    end
  end

  for (int port = 0; port < NUM_PORTS; port++) begin
    $display("NOTE  port %0d counters: TLP_RX %0d, TLP_TX %0d, BYTES_RX %0d, BYTES_TX %0d", port,
             value[port][gsw_model_pkg::COUNT_TLP_RX], value[port][gsw_model_pkg::COUNT_TLP_TX],
             value[port][gsw_model_pkg::COUNT_BYTES_RX],
             value[port][gsw_model_pkg::COUNT_BYTES_TX]);
    for (int counter = 0; counter < gsw_model_pkg::NUM_PORT_COUNTS; counter++) begin
      model_env.check_port_count(port, counter, value[port][counter], predicted[port][counter]);
    end
  end
endtask

// ============================================================================
// Helpers
// ============================================================================
function automatic gsw_tlp host_completion(input int target, input bit [7:0] tag);
  gsw_tlp tlp;
  tlp = tlp_completion(HOST_RID, STATUS_SC, source_rid(target), tag, 7'h0, 12'd4,
                       pattern(1, payload_seed));
  payload_seed += 32'h0001_0003;
  return tlp;
endfunction

function automatic bit [31:0] first_payload(input gsw_model_pkg::gsw_ref_tlp tlp);
  return (tlp.dws.size() > tlp.hdr_dws()) ? tlp.dws[tlp.hdr_dws()] : 32'h0;
endfunction

// ============================================================================
// Settings
// ============================================================================
localparam int PORT_STREAM_LIMIT = 20000;

// Module variables, because a forked process may hold its own copy of a local
bit port_streaming;
